Design
======

This document describes how the controller is built inside: the units, the
signals between them and the timing that each side may rely on. What is seen
at the ports and registers is specified in the Interface Specification. The
structs named here are defined in the shared package (``mch_pkg``).

Block structure
---------------

.. code-block:: text

   port 0 ──► ingress 0 ─┐                    ┌─► subchannel 0 ─► PHY 0
                         ├─► arbiter ch 0 ────┤
   port 1 ──► ingress 1 ─┤                    └─► subchannel 1 ─► PHY 1
                         └─► arbiter ch 1 ────┬─► subchannel 2 ─► PHY 2
                                              └─► subchannel 3 ─► PHY 3
   response 0 ◄── subchannels 0, 1, arbiter 0 completions, ingress 0 errors
   response 1 ◄── subchannels 2, 3, arbiter 1 completions, ingress 1 errors
   registers ──► configuration structs to every unit
   subchannels 0 to 3 ──► error log ──► registers

Each ingress checks a request against the pool table, decodes its address
and parks it in one of 32 slots. Both arbiters see every slot whose request
targets their channel, and each grants at most one request per cycle into one
of its two subchannels. A subchannel holds the read and write queues, the
scheduler with the bank and timing tracker, the refresh engine, the
row-hammer tracker, the PHY sequencer, the patrol scrubber, the write path (write buffer, read-modify-write
merge, RS encoder) and the read path (syndromes, decoder, read return buffer).

Conventions
-----------

* One clock (``clk``), one active-low asynchronous reset (``rst_n``). Every
  control flop is reset. Data flops with no reset are allowed where a valid
  flag guards them.
* A ``valid`` field or signal qualifies a struct for exactly one cycle unless
  the boundary has a ``ready``. With ``ready``, the payload holds until the
  cycle in which both are high.
* ``mch_ram_1r1w`` is the only way to build an array over 4,096 bits. Its read
  data appears the cycle after ``rd_en_i``. A read and a write of the same
  address in one cycle return the old data.

Host side
---------

Ingress to arbiter
~~~~~~~~~~~~~~~~~~

When a request passes the pool check, its ingress writes the header and line
into the slot's entry of the RAM copy for the request's channel and drives
``ingress_arb_new_o`` (``mch_ingress_new_t``) for one cycle. Both arbiters see
it, and only the arbiter of ``channel`` keeps it. From the next cycle on the
arbiter may grant the slot.

The arbiter's second stage picks at most one request per cycle. We call that
cycle the grant cycle *t*. The pick finishes late in the cycle, so the
arbiter registers the grant and drives it as ``arb_ingress_grant_o[port]``
(``mch_slot_sel_t``), valid for one cycle in *t* + 1. The ingress reads its
RAM copy for that channel in *t* + 1 and drives ``ingress_arb_hdr_o``,
``ingress_arb_data_o`` and ``ingress_arb_mask_o`` in *t* + 2. The grant also
frees the slot in *t* + 1, and the ingress returns the host's credit. A new
request can take the slot from *t* + 2 on, after the read, so it never
overwrites an entry that is still to be read. An arbiter never grants the
same slot twice.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Arbiter
     - Ingress
   * - *t*
     - stage 2 picks a group's head, the grant is registered
     -
   * - *t* + 1
     - ``arb_ingress_grant_o`` valid, counts, deficits and the group's list
       take the grant
     - RAM read, slot freed, credit returned
   * - *t* + 2
     - header, line and mask sampled
     - ``ingress_arb_hdr_o``, ``_data_o``, ``_mask_o`` valid
   * - *t* + 3
     - ``arb_sub_insert_o`` and, for a write, ``arb_rsp_cpl_o``
     -

A request that fails the pool check, or carries opcode 3, is never announced.
It waits in the ingress error queue, keeps its slot, and is handed to the
response unit of its port, which places it in the two-entry output queue of
the no-data channel. That queue also holds write completions, and a failed
write completes with ERROR too, so each of its entries carries a bit that
says whether it came from the ingress. When the link takes an ingress error
in cycle *e*, the response unit raises ``rsp_ingress_err_taken_o`` from a
flop in *e* + 1. The ingress keeps the slot and host of every error it has
handed over in a queue of three places. Two errors can wait in the output
queue, and a third can be handed over in the cycle in which the pulse of an
earlier one arrives. On the pulse the ingress takes the oldest of them off
``HOST_PENDING`` and registers its slot, which is freed in *e* + 2. The slot
can then be taken from *e* + 3, and the credit follows in *e* + 4 at the
earliest. For example, with ``HOST_CREDITS[h]`` at 2 and the no-data ready
held low, host *h* gets no credit back while both of its ERROR responses
wait at the port.

Both output queues of a port keep their head entry in flops, loaded with the
entry that the read pointer will name after the cycle's push and pop, so that
the response ports are driven from registers and not through the queue's read
multiplexer. The ports see the same values in every cycle as with a plain
first-word fall-through queue.

Arbiter to subchannel
~~~~~~~~~~~~~~~~~~~~~

The arbiter presents the granted request to its subchannel as
``arb_sub_insert_o`` (``mch_insert_t``) exactly ``ARB_INSERT_LAT`` (3) cycles
after the grant cycle, with the line and byte mask on ``arb_sub_wdata_o`` and
``arb_sub_wmask_o`` in the same cycle for a write. Both subchannels of a
channel share the data bus, since at most one insert happens per channel per
cycle. The insert cannot fail: the arbiter counts free entries of each queue
and the entries each host holds, and increments its counts on
``sub_arb_release_i`` (``mch_release_t``). A subchannel releases at most one
read entry and one write entry per cycle. The write queue keeps one entry for
the scrubber, so the arbiter starts from ``QUEUE_DEPTH`` free read entries and
``QUEUE_DEPTH - 1`` free write entries. Releases are registered before they
count, which only holds an entry one cycle longer.

``sub_arb_wr_block_i`` high in cycle *t* bars a write insert to that
subchannel in cycle *t* + ``WR_BLOCK_LEAD`` (4). The write path raises it for
the cycle in which a merge write-back owns the write buffer's write port. The
arbiter registers the block and stage 2 applies it directly to the pick of
*t* + 1, whose insert follows ``ARB_INSERT_LAT`` cycles later, so the lead is
one more than that latency.

``sub_arb_block_i`` works the same way for both kinds: high in cycle *t*, it
bars every insert to that subchannel in cycle *t* + ``WR_BLOCK_LEAD``. The
scrubber raises it while a late scrub waits for its entry (see Patrol
scrubber). The arbiter keeps it in ``block_q`` beside ``write_block_q``.

In the cycle after the insert of a write the arbiter pushes its completion
(``arb_rsp_cpl_o``) into the response unit of its port. The status is taken
in the insert cycle, OK or, when the subchannel has failed, ERROR, because
that is the cycle in which the write queue drops a write that meets a failed
subchannel. The completion is registered so that no path runs from the
failed flag at the arbiter's input to its completion output. The response
unit holds ``NODATA_POOL`` (32) completions, and the arbiter counts
reserved places, grants a write only while one is free, and frees one on
``rsp_arb_cpl_release_i``.

Host arbiter
~~~~~~~~~~~~

The arbiter keeps the requests of each host and subchannel (a group) as a
linked list over the channel's ingress slots, in arrival order, so the slot of
every group's oldest request sits in a register. A pick looks only at the
``G`` = 2 x ``NUM_HOSTS`` group heads (32 at the default), in two registered
stages. Stage 1 registers per group whether its head could go. Stage 2
masks what the grants still in flight would use up and picks one head. Every
count, deficit and list moves from the registered grant, one cycle after the
pick, so no path runs from the pick into a count.

We number the channel's slots *e* = 32 x port + slot (64 with two ports) and
the groups *g* = 2 x host + subchannel. A queue *q* is one subchannel and kind
(read 0, write 1), four per channel.

State
^^^^^

.. list-table::
   :header-rows: 1

   * - Register
     - Per
     - Contents
   * - ``next_q``
     - slot
     - slot index of the next younger request of the group
   * - ``write_q``, ``age_left_q``
     - slot
     - kind, cycles left to the age limit
   * - ``head_q``, ``second_q``, ``tail_q``, ``count_q``
     - group
     - oldest, second oldest and youngest slot, requests in the list (0 to
       64)
   * - ``queue_free_q``
     - queue
     - free entries
   * - ``held_q``
     - host, subchannel, kind
     - entries the host holds in the queue
   * - ``pool_free_q``
     - channel
     - free completion places of the port
   * - ``deficit_q``
     - queue, host
     - lines left in the host's turn (9 bits)
   * - ``turn_valid_q``, ``turn_host_q``
     - queue
     - host whose turn runs
   * - ``aged_last_q``, ``queue_last_q``
     - channel
     - group of the last aged pick, queue of the last round-robin pick (one
       bit each)
   * - ``grant_q``
     - channel
     - valid, group, slot, kind, round-robin pick, turn start
   * - ``grant_onehot_q``
     - group
     - the group of ``grant_q``, one bit each

A slot needs no valid bit or host. Its age counter is loaded with
``ARB_AGE_LIMIT`` on arrival and counts down to zero, and an idle slot's
counter does no harm because the next arrival loads it again.

Arrivals and grants
^^^^^^^^^^^^^^^^^^^

Each cycle every group applies the registered grant first and then the
arrivals of that cycle, port 0 before port 1 (cycle first, port index second).
A grant that hits group *g* unlinks the head: ``head_q`` takes
``second_q``, ``second_q`` takes ``next_q[second_q]`` and ``count_q`` drops
by one. An arrival is appended: ``next_q[tail_q]`` takes its slot unless the
list is empty after the unlink, ``head_q`` or ``second_q`` takes it when it
becomes the first or second request, and ``tail_q`` takes it. Two arrivals
to one group in the same cycle are chained as port 0, then port 1. The count
moves by the arrivals minus the grant. We keep the second request in a
register so that stage 1 reads the next head's kind and age straight from
the slot registers. Reading them through ``next_q[grant_q.slot]`` chained
two 64-way reads behind the grant and failed timing by 750 ps.

The same registered grant decrements ``queue_free_q`` and ``held_q`` of its
queue and, for a write, ``pool_free_q``. A registered release or completion
release adds one back. A write inserted into a failed subchannel is given back
to ``queue_free_q`` and ``held_q`` from a register of its insert cycle, since
the write queue frees its entry without a release, so a write queue's counts
can take two returns in one cycle. For a round-robin pick the grant also
updates its queue's turn and deficit as described below.

Stage 1
^^^^^^^

Stage 1 corrects each group for the registered grant, so that a group can be
picked again two cycles after its last pick. With *hit* set when ``grant_q``
names *g*, the effective head is ``second_q`` on a hit and ``head_q``
otherwise, and the effective count is ``count_q`` - *hit*. Stage 1 registers
per group: valid (effective count not zero), the head's slot, its kind and
aged (``age_left_q`` zero).

The counts that stage 1 reads in cycle *t* - 1 include every pick up to
*t* - 3, so stage 2 in cycle *t* must still account for the picks of *t* - 2
and *t* - 1. Stage 1 takes off the older one, which is ``grant_q`` in its own
cycle, and stage 2 the newer one, which is ``grant_q`` in its cycle. So stage 1
registers per queue whether at least one and two entries are free after the
grant in ``grant_q``, the same two flags of the completion pool, and per group
whether the host cap of the head's kind has room for one more entry after
that grant (it counts only when ``grant_q`` names the group and the head's
kind). The register file stores no cap below 2, so the bound's condition
of at most ``HOST_CAP`` - 2 held entries can be met at every setting and a
host that holds nothing always has room. For the bound
checker it also registers the plain flags of one, two and three free
entries or places and of room for two under the cap.

Stage 2
^^^^^^^

A group is eligible when its stage-1 entry is valid, it was not picked in
*t* - 1 (``grant_onehot_q``), its cap flag is set, its queue shows two free
entries if ``grant_q`` uses the queue and one otherwise, and for a write the
pool shows the same against a write in ``grant_q`` and the subchannel is not
write-blocked. No group of a subchannel with ``block_q`` set is eligible. Note that a host cap belongs to one group only, and the group
sits out *t* - 1, so only the pick of *t* - 2 can count against it.

Stage 2 chooses the room flag of each queue and of the pool with its own
pick before it registers them (``queue_ok_q``, ``pool_ok_q``), and it keeps
the queue of a round-robin pick in ``served_q``, so eligibility starts from
registers. Choosing them after the grant register had put the grant's fanout
of over a hundred loads in front of every head.

If any eligible head is aged, we pick the first aged eligible group after the
last aged pick (``aged_last_q``) in group order, wrapping to the lowest, and
load ``aged_last_q`` with it. Otherwise
the four queues take turns: a queue is a candidate when an eligible head of
its kind waits in one of its subchannel's groups and it was not the queue of
a round-robin pick in *t* - 1. The first candidate queue after the last one
(``queue_last_q``) wins, and its deficit round robin picks the host. The host
whose turn runs stays while it has a candidate and a deficit above zero.
Otherwise a new turn starts with the next candidate host after the current
one. ``aged_last_q`` and ``queue_last_q`` are loaded in the pick cycle, like
``grant_q``.

The aged pick and each queue's host pick form no one-hot grant. They carry
the head's slot, group, kind and queue as data through two balanced trees of
2:1 multiplexers (``mch_arb_pick_data``), one over the requests after the
last pick and one from the lowest, each node steered by the OR of its lower
half. The queue turns choose between the four results in the same way. The
slot is therefore ready as early as a one-hot grant would be, without the
AND-OR over 32 groups behind it, which synthesis had built as a chain. The
one-hot pick that ``grant_onehot_q`` and ``aged_last_q`` hold is decoded
from the picked group. The queue turns also keep a one-hot pick
(``mch_arb_rotate``), which finds its first request with an OR tree over the
lower bits rather than the usual x & -x, because synthesis builds that as a
ripple carry.

A new turn sets the host's deficit to its carry, capped at one quantum, plus
``HOST_QUANTUM[h]`` minus the line just granted (a quantum of zero counts as
one). A pick within a turn takes one line off. Aged picks leave turns and
deficits alone. A deficit is cleared while its group is empty.

Because a queue is never picked by the round robin in two consecutive cycles,
its turn and deficits always hold every earlier pick of that queue when they
are read, so a deficit is never overdrawn and stays unsigned. This costs no
bandwidth, since a subchannel serves at most one line every two cycles. The
group skip is needed for aged picks too, because stage 1 has not yet seen the
pick of *t* - 1.

The pick registers into ``grant_q`` the group, the head's slot index taken
from stage 1 and the kind. The grant to the ingress has a register pair per
port (valid, slot) loaded with the same pick, port ``slot[5]`` and slot
``slot[4:0]``, with no encoder after it. One register for both ports failed
timing on its fanout into the two ingresses.

The header, line and mask come back from the ingress one cycle after the
grant reaches it and are selected by the grant's registered port. With one
port that register still has one bit, so we pad the port inputs with zeros
to two entries. A read of an unpadded array could pass its end there, which
simulation gives as X and synthesis as any value.

Pipeline
^^^^^^^^

A request whose new-request event is in cycle *n* is linked at the end of
*n*, seen by stage 1 in *n* + 1 and picked in *n* + 2 at the earliest, as
before.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Group *g*
     - Shared counts
   * - *t*
     - stage 2 picks the head of *g*
     - in-flight picks masked
   * - *t* + 1
     - ``grant_q`` valid, stage 1 uses the next head, *g* not eligible,
       head and count move at the end
     - counts and deficit move at the end
   * - *t* + 2
     - *g* eligible again with its next head
     - the pick is taken off by stage 1
   * - *t* + 3
     - insert
     - the pick is in the stage-1 flags

Age bound
^^^^^^^^^

Let cycle *a* be the first in which request *r* of group *g* has
``age_left_q`` zero, and *k* the number of older requests that stage 1 still
holds in *g* in that cycle. The bound needs these conditions in every cycle
from *a* until *r* is picked, for *r* and for every older request of *g*,
each for its own kind:

* the registered count of its queue shows at least three free entries,
* its host holds at most ``HOST_CAP`` - 2 entries of its kind in the
  subchannel,
* for a write, at least three completion places are free and the registered
  write block of the subchannel is low,
* for either kind, the registered block of the subchannel (``block_q``) is
  low.

Then *r* is picked by cycle *a* + ``G`` + *k* (``G`` + 1), which is
*a* + ``G`` when *r* heads its group. The older requests count because they
block *r*. For example, a read behind a write that waits for a completion
place waits as long as the write does.

Take *k* = 0 first. Three free places cover the two in-flight picks of a
queue or of the pool, and room for two covers the one pick of *t* - 2 that
can use the cap, because the group sits out the cycle after its own pick.
So from *a* + 1 on *g* is eligible in every cycle unless *r* itself was
picked. An aged head is then waiting, so every cycle has an aged pick. Say
*d* groups lie between the last aged pick and *g* in group order, with *d* at
most ``G`` - 1. An aged pick of another group *h* must come from that
stretch, because *g* is eligible, and it moves the last aged pick to *h*, so *d*
falls by at least one. Hence at most ``G`` - 1 other groups go before *g*,
which is picked in *a* + ``G`` at the latest.

For *k* > 0 the older requests go first. They arrived earlier with the same
limit, so they are aged too, provided ``ARB_AGE_LIMIT`` was not changed while
they waited. After any pick of *g* in cycle *t*, *g* sits out *t* + 1, and
from *t* + 2 on the argument above applies with *d* at most ``G`` - 1, so
the next head of *g* is picked by *t* + ``G`` + 1.

A queue that is full because its entries wait for the DRAM holds every grant
to it, so the bound is conditional. When a condition fails we start again
from the next cycle in which all of them hold, with *k* taken in that cycle,
because the argument starts from any cycle in which the head is aged.

The bound checker tracks the argument per group. It calls *g* ready in a
cycle when its stage-1 entry is valid and aged, the stage-1 flags show three
free queue entries, room for two under the cap and, for a write, three free
completion places, the registered write block is low, the registered block
of its subchannel is low, and ``grant_q`` does not name *g*. A ready group is eligible. A run is a stretch of consecutive
cycles in which *g* is ready and not picked. The run plus *d* never exceeds
``G`` - 1, so no run reaches ``G`` cycles. Note that ready uses the
registered stage-1 flags, not the state of the current cycle, which would see
an aged head one cycle before stage 2 can pick it. The formal proof checks
the bound itself, from the request's age to its grant.

Fairness
^^^^^^^^

Within a queue the deficit round robin is the same rule as before, and the
skip after a round-robin pick keeps it exact: every deficit that is read
includes every grant of its queue, so no deficit is overdrawn and no turn is
cut short by a stale pointer. A backlogged host gets its quantum per turn,
plus at most one quantum carried, whatever another host offers, and the host
that offers eight times its share only stays backlogged. The skip limits a
queue to one round-robin grant every two cycles, which the subchannel cannot
drain faster than anyway. The grant lag therefore adds no error term, and
the other hosts keep at least 90% of their weighted bandwidth as before.
Aged grants bypass the deficits as before and are rare under this load.

Bound checker
^^^^^^^^^^^^^

``mch_host_arbiter_chk`` carries these concurrent assertions:

* Age bound: no group is ready, as defined under Age bound, for ``G``
  cycles in a row without a pick.
* Group order: every grant names the oldest waiting request of its group,
  checked against the checker's own arrival order.
* At most one grant per cycle over the ports of the channel.
* No slot is granted twice, or granted without a request in it.
* Count conservation: per queue, free entries plus entries granted and not
  released equal ``QUEUE_DEPTH`` (reads) or ``QUEUE_DEPTH`` - 1 (writes).
  The same holds for the held entries per host cap, the completion pool
  against ``NODATA_POOL``, and each group's count against its arrivals less
  its grants.
* No free count below zero: a registered grant never meets a queue, cap or
  pool without a free place, and a deficit never wraps.
* No group is picked in two consecutive cycles, and no queue by the round
  robin.
* Subchannel block: no group of a subchannel is picked while its
  ``block_q`` is set, and a block in cycle *t* leaves no insert to the
  subchannel in *t* + ``WR_BLOCK_LEAD``.
* Every cap from the register file is at least 2, and the header read names
  one of the channel's ports.

Subchannel
----------

Configuration inputs
~~~~~~~~~~~~~~~~~~~~

The subchannel registers its configuration as it enters: the timing
registers, the scheduler's watermarks and age cap, the replay window, the
retry limit, the read margin, ``INIT_LENGTH``, the row-hammer and RAA
settings, and the scrub and refresh settings. Each copy loads in every cycle
and resets to the register file's reset value, which both take from the
package, so the copy and the register agree until the first write. A write
whose access phase is in cycle *t* is in the register file from *t* + 1 and
reaches the units of the subchannel in *t* + 2, one cycle after the rest of
the controller sees it.

We pay that cycle for timing. Without the copies, the retry limit reached
``sub_arb_wr_block_o`` through the recovery, the replay of a WR and the write
buffer's read port, and the scrub enable reached ``sub_arb_block_o`` through
the scrubber's ``running`` and the late-scrub block. A path from an input
straight to an output gets no time under the port budgets, because the
output and input delays of two neighbours add up to the cycle. The timing
registers also reached the PHY guard's gap counters through some 40 gates.

We register the settings and not the block. A register on
``sub_arb_block_o`` would come on top of the arbiter's own input register,
so a late scrub would be placed five cycles after it is late instead of
four, and the block would outlive a disable or a failure by a cycle. With
the settings registered the block stays a few gates behind flops.

The scrub and refresh settings are written while scrubs and refresh ticks
run, so their extra cycle can be seen, and the Interface Specification
states it (section Registers). Three cases need care:

* A due scrub can still be placed in the cycle after ``SCRUB_CTRL.ENABLE`` is
  cleared, and a ``STATUS`` read set up in that cycle would show
  ``SCRUB_BUSY`` clear for it. The register file keeps the enable of the
  cycle before (``scrub_enable_seen_q``, the value the subchannels hold). In
  the one cycle in which that copy is set and the register is clear, it
  reads ``SCRUB_BUSY`` as set for every subchannel whose scrubber still
  runs, that is with init done and not failed, which the register file sees
  in the same cycle as the scrubber. From the next cycle on the bit shows
  the placed scrub.
* A ``SCRUB_ROWS`` write in cycle *t* can meet the last insert of a row in
  *t* + 1, which steps the walk against the old ``LAST``. For example, with
  ``LAST`` lowered from 400 to 300 while the walk finishes row 300, the walk
  moves to row 301. The new range takes over in *t* + 2 and finds the walk
  outside it, so the walk finishes row 301 and goes on at ``FIRST``, as after
  any write that leaves the walk outside the range.
* The refresh tick is registered from the register file's enable of the
  cycle before, and the refresh engine's copy holds that same value. A tick
  in the cycle after ``REFRESH_EN`` is cleared is therefore added to the debt,
  or counted in ``REFRESH_LOST`` with the debt at eight, and the debt is
  cleared in the next cycle as the engine turns off.

**Timing writes.** The timing copies have a harder problem than the extra
cycle. A write whose access phase is in cycle *t* must hold from *t* + 2 for
every command, also against commands driven before the write, but the bank
tracker loads each counter when the earlier command is placed, from the
value in force then, and never looks at a running counter again. A raised
``T_RFC`` would not reach a REFab that went out just before. The scheduler
also places a command two cycles before the DFI sees it, so the command of
*t* + 2 is chosen in *t*, when only the register file knows of the write.

We do not touch the tracker. Instead the register file raises
``regs_sub_retime_o`` for exactly the access phase of every write to a
timing register that sets a distance, from a flop loaded in the setup phase
like the other write pulses. Every subchannel ORs the flag into the
scheduler's stall, so the placement of *t* is dropped, and from *t* + 1 the
PHY guard's settle (see PHY sequencer) keeps the stall up until the largest
new distance has passed. A stall drops only what stage 2 placed, so the
tracker, the queues and the refresh request are left as they are, and a
dropped refresh is simply placed later. Every command driven before the
write was on the DFI by *t* + 1, and the first one after the settle keeps
the largest new distance from slot 3 of *t* + 5, so it keeps every distance
from every earlier command. A lowered value leaves a running counter with
its old, larger remainder, which is safe.

``T_CL`` and ``T_REFI`` set no distance and raise no flag. A RD's record
takes ``T_CL`` in the cycle after the RD is driven, when the copy is still
old, so a RD driven up to *t* + 1 is aligned with the old value.

For example, with the reset timing set and ``T_REFSBRD`` written 51 in cycle
2536, the placements of cycles 2536 to 2659 are dropped and the next REFsb
can be placed in 2660, on the DFI in 2662.

This costs a quiet period after every timing write, 124 cycles at the reset
values and at most 276 (every distance register at 1,023 and ``T_CWL`` at
48). Timing registers are written only while the controller is idle, so
only refresh, RFM, scrub and recovery feel it, and requests that arrive
during the settle wait for its end.

Only ``FAILED_CHIP``, the init start and the init table entry stay live.
``FAILED_CHIP`` applies to bursts whose first beat arrives after the write,
and the init entry's read goes through the register file and back. None of
them reaches an output of the subchannel in its own cycle.

Queues
~~~~~~

``mch_queues`` holds the read queue and the write queue of ``QUEUE_DEPTH``
entries each, compares every insert with both queues on the line address
(``mch_dram_addr_t``), and applies the same-line rules of the Interface
Specification. A write entry's index is also its write buffer line, and
``queue_wrp_alloc_o`` gives it in the cycle of the insert so that the write
path stores the line in that cycle.

To the scheduler the queues present, registered, one ``mch_sched_cand_t`` per
entry for host reads (``rd_cand``), for writes whose WR may issue
(``wr_cand``) and for partial writes that need a DRAM read to merge
(``mrd_cand``). ``ready`` means the command may issue now as far as ordering
goes, and once set it stays set until the entry's command issues. ``aged``
means the entry has waited at least the age cap. The older matrices give, for
each entry *i*, the set of valid entries older than *i* (bit *j* of row *i*).
The counts are the valid entries of each queue. The write queue keeps its
count of host entries in a register and adds the scrub entry from that
entry's state, so the scrubber's line compare never reaches the count.

An issue (``sched_queue_issue_o``, ``mch_col_issue_t``) names the source and
entry of the column command that the scheduler placed in that cycle. For a RD
the queues answer in the same cycle with ``queue_rdp_ret_alloc_o``
(``mch_ret_alloc_t``), which tells the read path who owns the return slot.

A read entry is released when its RD retires or its forward is done. A write
entry is released when its WR has retired and no forward or merge still
depends on its line (DR-4). Write entries are released one per cycle in round
robin, and the release tells the arbiter the entry's host. Each write entry
records whether it was inserted before its subchannel failed, and only those
entries go through the release. A write inserted from F on leaves its entry
in the next cycle without a release, and the arbiter gives its entry and host
cap back itself (see Failed state under Alert recovery). Before a failure every
entry carries the mark, so the release is plain round robin.

Forwards and merges from the write buffer are each picked by round robin, one
per cycle, from a registered vector of the entries that were eligible in the
cycle before, that is, whose tail held full data. The pick checks each
entry's own state again, so an entry that was granted or dropped in between
is never picked. The other half of the condition cannot go stale, because a
tail keeps its full data while a forward or merge counts on it. A forward or
merge therefore starts one cycle after its tail holds full data.

Each line has at most one *tail*, the youngest host write of the line whose WR
has not retired. Reads and partial writes match only the tail, and the tail's
retirement clears it in the same cycle. The ordering models found that
matching any queued write lets a read be forwarded from a write that a younger
one has already superseded. Read entries become ready the cycle after their
insert and write entries a cycle later. The scrub entry is the last write
entry (``QUEUE_DEPTH`` - 1). A scrub that finds a tail is dropped at insert and
reported as done. A scrub cancelled after its RD was seen ready still completes
the RD and ignores the data, because a ready flag cannot be withdrawn. While
the scrubber's ``scrub_queue_late_i`` is high, the scrub entry's WR and merge
RD candidates are aged whatever their age count says.

For a RD the return slot owner also carries the DRAM address of the entry
(``mch_ret_alloc_t.dram``), taken from the issued entry's candidate, and a
merge RD carries the host of its partial write. The idle flag that the refresh
engine and ``STATUS.IDLE`` see counts host entries only, so a queued scrub
neither postpones a refresh nor keeps the subchannel busy.

Scheduler and tracker
~~~~~~~~~~~~~~~~~~~~~

``mch_scheduler`` contains the bank and timing tracker (``mch_bank_tracker``).
It places at most two commands per cycle and drives them on
``sched_phy_cmd_o`` together with the issue to the queues, in the same cycle.
The PHY sequencer drives them on the DFI one cycle later, so a command placed
in slot *k* with the issue in cycle *t* reaches the DRAM at DRAM clock
4(*t* + 1) + *k*. A two-slot command (ACT, RD, WR, MRW) starts in slots 0 to 2
and its second slot stays empty. The two commands of a cycle never share a
slot or a bank, and each lane holds one kind of command:

=============================  =====================================  ==================
Cycle                          Lane 1                                 Lane 0
=============================  =====================================  ==================
With a column command          refresh command, ACT, PRE or nothing   RD or WR
Without a column command       refresh command, ACT, PRE or nothing   nothing
ACT and PRE pair               ACT, or nothing if it found no slot    PRE
=============================  =====================================  ==================

Only a RD or WR in lane 0 comes with an issue to the queues, so a PRE in lane
0 names no entry and no return slot. Every ACT is in lane 1, so there is at
most one ACT per cycle. The lanes of a pair are chosen before the slots are
known, to keep the slot logic off the payload select, so a PRE picked first
stays in lane 0 even when the ACT beside it finds no slot.

The select stage works from tracker state that is two cycles old and makes up
for it with the commands it placed in those two cycles (``mch_sched_flight``).
It picks the oldest ready column command, aged entries first, then entries in
a bank group other than the last column command's. Beside it, it places a
refresh command if one is requested, or else the oldest ready ACT or PRE,
where an ACT wins over a PRE of the same class. A row conflict is precharged
only when no row hit to its bank waits, or no aged hit if the conflicting
entry is aged, or at once if it is the entry that aged first.

**Read and write mode.** A subchannel serves reads until its write queue
holds ``HIGH`` writes and then drains writes down to ``LOW`` (``drain_q``). An
aged WR at the head interrupts read mode for itself alone, and only once its
column may go: its row is open and ``T_RCD`` has passed, and no forced
refresh holds its bank. Until then its PRE and ACT are placed in read mode
beside the reads, its ACT or PRE wins a tie of class against the reads, and
its row hit keeps reads to other rows of that bank from closing the row. For
example, at a ``T_RCD`` of 80 nCK a row-miss WR would otherwise hold write
mode for about 28 cycles while it opens its row, with one or two WRs placed
in that time, and rows opened for reads just before a forced refresh would
be closed unused.

When the aged WR becomes the head in write mode, write mode stays until it
has gone, unless its ACT is held, and its PRE and ACT go even while the ACTs
of other WRs are stopped because the mode is about to end. Its row then opens
during the read-to-write turnaround that it has to wait for anyway. Leaving
write mode first would open the row under reads, and each RD placed before
its column may go starts ``T_RTW`` again. At a ``T_RTW`` of 252 nCK that is a
second turnaround of 63 cycles, which takes the head past its bound.

A held entry (row hammer, or its bank in a refresh request) gets no ACT, so it
may not close its bank either. It sets neither the head's nor the aged
conflict's closing. A drain whose ready WRs are all held row misses, or WRs to
the banks of a forced refresh, is suspended. ``drain_q`` stays set and reads
go, and write mode comes back as soon as one WR can go. We suspend rather than
end it, because a forced REFab holds every WR and ending the drain there would
lose its hysteresis. The reverse holds as well. While every ready read and
merge read is held and some WR can go, writes are wanted (``reads_held``)
without setting ``drain_q``, and the reads take the data bus back as soon as
one of them can go. Without this the subchannel idles through the hold before
a forced refresh whenever all its reads are row misses, and a row just opened
for a WR can wait there until the force closes it. An aged RD or merge read at
the head ends this as it ends a drain. The lookups register whether the head's
column may go and whether any RD, merge read or WR can place its next command,
so the next mode still comes from stage 2 registers alone.

A change of mode also waits for the rows that were just opened for the side
being left. The first column command after a change waits for the turnaround
(``T_CWL`` + 8 + ``T_WTR_L`` from a WR to a RD, 12 cycles at the reset timing,
against a ``T_RCD`` of 7 cycles), so a row opened a few cycles before the
change could otherwise sit unused until a forced refresh closes it. We keep
one mark per bank for each side (``read_rows_q``, ``write_rows_q``). An ACT
placed for a RD or a merge read sets the read mark of its bank, and an ACT
placed in write mode for a WR sets the write mark. A mark clears when a RD or
WR goes to its bank, or when any RD or WR goes once the bank's column is
allowed, or when the bank is closed, closing or in a forced refresh. A drain
then starts only once no read mark is set, and write mode ends only once no
write mark is set. From the cycle in which the change is first wanted, the
side being left gets no new ACT (merge reads stop with the reads), so each
wait is at most about ceil(``T_RCD``/4) + 2 cycles. A write mark holds the
mode only while some WR can go, so that WRs which are all held cannot keep
it. The lookup sees a new row only three cycles after its ACT, and until then
the WR it was opened for looks like a closed-bank WR, held if an ACT hold for
a refresh has just started. So every WR ACT holds write mode for the two
cycles after it regardless. For
example, if a drain is wanted in cycle 100 and a row was opened for a RD in
cycle 98, its RD can go in cycle 105, the mark clears, and the first WR
follows after ``T_RTW``.

Aged heads are exempt, because the Interface Specification sends aged requests
ahead of all others in either mode. An aged WR interrupts read mode as soon as
its column may go. While the head WR's own row waits for ``T_RCD``, no row is
opened for a RD, so the rows it can leave behind are those opened up to a few
cycles before the head WR aged.

An aged RD or merge read at the head is served from write mode in a similar
way. It gets its PRE and ACT in write mode, and write mode ends once the write
marks are clear, whether or not its own column may go yet, because read mode
would leave the rows just opened for WRs to a forced refresh. In that time no
WR gets an ACT, and the head's bank is kept from the PREs of WRs (the lookups
see no read hits in write mode while WRs are ready). Only WRs to rows that
were opened for WRs and have had no column command of their own get the data
bus, because every other WR would restart the turnaround that the RD then
waits for. A third mark per bank (``write_rows_unused_q``) holds these rows.
It is set with the write mark but cleared only by a column command to its own
bank or by the bank's close, so it covers every bank with a write mark. For
example, at the reset timing, if a row is opened for a WR in cycle 99 and an
aged RD to a closed bank becomes the head in cycle 100, the RD's ACT goes in
about cycle 101 and the marked WR in about cycle 106. Read mode starts once
that WR has gone, in about cycle 108, and the RD follows the turnaround from
it, in about cycle 118. The wait for the marks lasts at most ``T_RCD`` and the
column spacing of those rows, less than the row miss that the head's bound
allows. A merge read at the head, a scrub's RD among them, waits the same way.

A read mark does not hold writes back while every return slot is
taken, because a host may hold its data channel for any time. Full return
slots are an exception of the refresh rule anyway.

In a cycle without a column command or refresh command, the oldest candidate
of the other kind goes beside the first one, so an ACT and a PRE (to different
banks) can share a cycle. With nearly every access a row miss, each line needs
a PRE, an ACT and a column command, and the pair keeps the PREs from taking
the cycles that the ACTs need. The first command keeps the earliest slot that
its timing allows, and the second takes the earliest slot left. For example,
an ACT legal from slot 0 beside a PRE in slot 2 goes to slots 0 and 1, while a
PRE legal only from slot 2 beside an ACT in slots 2 and 3 waits for the next
cycle. Two ACTs never share a cycle, because they would be at most 2 nCK apart
and tRRD_S is at least 8 nCK, and two PREs never do either. A PREAB, PRESB,
REFAB or REFSB is never paired with another non-column command.

A PRE in lane 0 closes its bank in the tracker, which starts tRP from it, and
it keeps column commands away from that bank for the two cycles before the
tracker shows the bank closed. The column spacing, the return slots and the
bank group of the last column command follow only a RD or WR in lane 0.

The select stage is the scheduler's longest loop, because each pick depends
on the commands placed in the cycle before. We keep the work after the
registers small. What the older of the two pairs in flight means for each
entry (its bank taken, the column and ACT spacing left) is worked out a cycle
ahead, while that pair is still the newest, against the stage 1 banks, and is
registered with the lookups. The newest pair keeps its entries one-hot and its
command kinds in flags beside it, so an entry only compares its bank. Each
pick folds its classes into the age order, which is known early in the cycle,
so only one oldest-of-set step follows the candidates. Per-bank flags are read
through a one-hot bank group and bank registered for each entry. A hold from
the PHY sequencer clears the valid bits of the stage 3 registers instead of
every candidate, because it follows the raw alert input. The payload of a
lane loads in every cycle that runs, so the fields of a lane whose valid bit
is low carry no meaning. The kind flags of stage 3 (read, write, PRE, ACT,
refresh and the bank scope) are built from the choices of stage 2 (which pick
won, whether a refresh was placed, whether the row was open) and not decoded
from the opcode after the lane select. The bank scope and refresh flags are
registered without lane 1's valid bit, which is the last signal of stage 2,
and the in-flight table takes them ANDed with the registered valid bit. The
column pick is the latest input of lane 1, so its valid bit and ACT flag are
worked out for both outcomes, with and without a column command, and the
column pick selects between them at the end. The PRE of a pair is valid in
lane 0 when no column command is placed and the PRE would have been placed
without one. None of this moves a command by a cycle.

The lookups of stage 1 do not decode an entry's bank address. Each queue
keeps a one-hot copy of every entry's bank (32 bits), which selects the
tracker's row, open flag and slots for the entry and tells which per-bank
flags the entry counts towards. Decoding the address there would put the
bank bits and a decoder, with fan-outs of up to 69, ahead of the row compare.
The copy loads from the insert address in every cycle that its entry is
free, so it holds the inserted bank from the insert on. It stays off the
insert select because in the write queue that select comes late, after the
scrub's line compare.

A RD names a free return slot taken from ``rdp_sched_ret_free_i``. A slot shown
free in cycle *t* may be named by an issue in cycle *t* + 1 or *t* + 2, and the
scheduler names at most one per cycle and none twice.

A request with ``rfm`` set is placed like a refresh of the same kind: the
banks it covers are closed with a PREab or PREsb first, and then RFMab or
RFMsb goes out once the tracker allows it. The tracker treats RFMab as REFab
(``T_RFC``) and RFMsb as REFsb (``T_RFCSB`` to the same bank index,
``T_REFSBRD`` to the others), and ``sched_ref_done_o`` pulses for an RFM as
for a REF. Every ACT carries the host of its entry in ``mch_sched_cmd_t.host``
of lane 1, taken from ``mch_sched_cand_t.host``, so that the ACT report names
the host that opened the row. A scrub's ACT and every other command carry
host 0. An ACT picked for the write queue's last entry, which is kept for the
scrubber, also raises ``sched_phy_act_scrub_o``, registered in stage 3 beside
lane 1 and low unless lane 1 holds a valid ACT.

**Row-hammer holds.** An ACT is held when its row is hot, when the row-hammer
tracker's hot table is full, or when the rolling activation count (RAA) of its
bank is at the maximum. Stage 1 compares every read and write entry's bank
group, bank and row with the four rows of ``rh_sched_hot_i`` and registers
one held bit per entry, together with ``rh_sched_hot_full_i`` and the entry's
bit of ``ref_sched_act_block_i``. That is 64 compares of 21 bits against four
rows, and registering them keeps them off the select path. Stage 2 offers a
held entry neither for an ACT nor for a PRE. A PRE would only close a row that
other entries may still hit, while the ACT behind it could not follow. Column commands are never held, because a row hit activates nothing.
Replayed ACTs never pass through the scheduler, so they are never held.

The hold takes effect two cycles after its input changes. A hot row that
appears on ``rh_sched_hot_i`` in cycle *h* is in the held bits in *h* + 1, so
the first ACT held is one that would have been placed in *h* + 2, while an ACT
to it may still be placed in *h* + 1. The same holds for
``rh_sched_hot_full_i``, which the tracker raises in the same cycle as it
would have shown the row. Counted from the ACT that makes the row hot:

.. list-table:: Hot-row hold, ACT driven on the DFI in cycle *t*
   :header-rows: 1

   * - Cycle
     - What happens
   * - *t* - 1
     - ACT placed on ``sched_phy_cmd_o``
   * - *t*
     - ACT driven and reported on ``phy_act``
   * - *t* + 3
     - the row is in ``rh_sched_hot`` (or ``rh_sched_hot_full`` is high)
   * - *t* + 4
     - held bit registered, stage 2 selects no ACT to the row
   * - *t* + 5
     - first cycle in which an ACT to the row would have been placed and is
       held instead

The last ACT that can escape the hold is placed in *t* + 4. ACTs start in
slots 0 to 2, so the next ACT to the same bank is placed
ceil((``T_RC`` - 2)/4) cycles after the one of *t* - 1 at the earliest, and
the hold is in place in time whenever ``T_RC`` is at least 23 nCK. For the RAA
maximum the count moves in *t* + 1, ``ref_sched_act_block`` in *t* + 2, and
the first ACT held would have been placed in *t* + 4, which needs ``T_RC`` of
at least 19 nCK. The Interface Specification asks for 24 nCK, which covers
both. The reset value is 78.

Refresh
~~~~~~~

``mch_refresh`` adds one to its debt on every tick of ``mch_refresh_tick``,
which is common to all subchannels, and asks the scheduler for a refresh with
``ref_sched_req_o`` (``mch_ref_req_t``). ``force_now`` is set when the debt is
at or above its limit and for every RFM. While it is set the scheduler places
no ACT and no column command to a bank that the command must close, so that
the PRE becomes legal within a bounded time. ``sched_ref_done_i`` pulses when
the REF or RFM is placed.
The request is registered and is low in the cycle after a done, so the
scheduler treats a request as taken until it has seen it drop. With same-bank
refresh the four bank indices are requested in order and only the done of
bank 3 lowers the debt.

A tick is added to the debt whenever the debt is below 8, also while a forced
refresh waits or the debt is above a limit that software has just lowered.
The engine then asks for forced refreshes one after another until the debt
is below the limit again. A tick that finds the debt at 8 (after a
done in the same cycle is paid) is lost and pulses ``ref_regs_lost_o`` for one
cycle. For example, with the limit at 4 and the debt at 4, a tick that comes
before the forced REF is placed takes the debt to 5, and two forced refreshes
follow back to back.

Nothing is placed while an alert recovery holds the scheduler, so the ticks
of a long recovery add to the debt beyond the limit plus one. After the
resume the forced refreshes pay it back one after another. The debt checker
(``mch_refresh_debt_chk``, bound into the subchannel because it needs the
scheduler's hold) keeps a ceiling for this. While the debt is within the
limit the ceiling is the limit plus one. While the scheduler is held, not
initialized or stalled it is 8. Otherwise, once the debt is above the limit,
the ceiling is the lowest debt seen since plus one, so after a recovery or a
lowered limit the debt must fall and may grow by at most one tick on the
way. For example, with a limit of 1 and a ``T_REFI`` of 3,120 nCK (780
cycles), a run of alerts that holds the scheduler for 3,000 cycles lets three
or four ticks through, and the debt can reach 4 or 5 before the resume.

The engine takes ``CTRL.REFRESH_SAME_BANK`` only while no round is open. A
round opens with its first request and closes with the done that completes
it, so a mode change waits for the round in progress, and every done is
counted in the mode its REF was asked for. This holds even when an idle
payback request is withdrawn after the scheduler has taken it, because the
round stays open until the REF is done. The engine uses the debt limit as
the register file delivers it, 1 to 8, since the register file already turns
a written 0 or a value above 8 into 8.

**Rolling activation counts.** The engine keeps one RAA count of ``RAA_W``
(10) bits per bank, 32 per subchannel, in flops. Each cycle a bank's count is
raised by one for an ACT to it on ``phy_ref_act_i`` (placed or replayed),
saturating at 1023, and is then lowered, not below 0, by what the done of that
cycle covers:

.. list-table::
   :header-rows: 1

   * - Done
     - Banks lowered
     - By
   * - REFab
     - all 32
     - ``ref_decrement``
   * - REFsb of bank index *i*
     - bank *i* of every bank group
     - ``ref_decrement``
   * - RFMab
     - all 32
     - ``initial_threshold``
   * - RFMsb of bank index *i*
     - bank *i* of every bank group
     - ``initial_threshold``

The counts are held at 0 while ``RH_CTRL.ENABLE`` is clear or init is not
done. From the counts the engine registers two flags per bank: *over* when the
count is at or above ``initial_threshold`` and *at maximum* when it is at or
above ``max_threshold``. The second set is ``ref_sched_act_block_o``, indexed by
{bank group, bank}. A count that moves in cycle *t* + 1 (ACT reported in *t*)
is in the flags in *t* + 2.

**RFM requests.** An RFM is wanted by the tracker (``rh_ref_rfm_req_i``) or by
a bank that is over. Among the banks, one at maximum goes first, and then the
lowest index. When both sources want one, they take turns: a flag remembers
which source had the last RFM and the other one wins the next tie. The request
drives ``rfm`` and ``force_now``, ``all_bank`` from ``RH_CTRL.RFM_ALL_BANK``
and the bank index of the chosen bank in ``bank``. The engine picks what to
request in this order:

#. a forced refresh (debt at or above the limit), including the rest of a
   round of REFsb that was forced,
#. an RFM,
#. an idle payback refresh. An RFM may go between two REFsb of an idle round.

Once an RFM is chosen (``rfm_new``), the engine keeps its source,
``all_bank`` and bank index in ``rfm_kept_q`` and its neighbours until the
RFM's done, and asks for that RFM and no other. Its banks are held and then
closed, so a request that moved to another bank index would leave those banks
closed for nothing and let ACTs reopen the first ones. So a count that
reaches the threshold in a lower bank, or the other source's turn, waits for
the next RFM. A forced refresh still goes ahead of a kept RFM, and the pause
after a done still applies, so the request may show a REF in between, but the
next RFM request is the kept one. A failure, the loss of init done and reset
drop it.

**RFM lead.** A forced request stops the RD and WR of its banks at once, and
the RFM is usually called for by an ACT to one of them a few cycles earlier.
If we asked for it straight away, that row would be closed before its RD or
WR could go, and its next ACT would call for the next RFM. At ``RH_LIMIT`` 0
or 1, or ``RAA_THRESHOLDS.INITIAL`` 1, every ACT does, so the subchannel
would hang. So from the cycle after the choice ``rfm_hold``, decoded from the
kept RFM, holds the ACTs of its banks through ``ref_sched_act_block_o``, and
the request waits for a lead while RD and WR to those banks go on. Per bank
index a counter (``lead_left_q``) is loaded with ``lead_q`` by every ACT report
to that index, recovery ACTs included, and counts down to 0. The lead is done
when the counter of the RFM's index (all four for RFMab) is 0:

  ``lead_q`` = ceil(``T_RCD``/4) + ceil(max(``T_RTW``, ``T_CWL`` + 8 +
  ``T_WTR_L``, ``T_CCD_L_WR``, ``T_CCD_L``)/4) + 2

The first term is the row's own wait, the second the longest spacing that
other RDs and WRs can put in front of its column command, and the two cycles
cover a change of mode for an aged head. At the reset timing the
lead is 7 + 12 + 2 = 21 cycles, and at the largest register values it is 772,
within the 10-bit counters. ACTs placed before the hold reaches the scheduler
are reported up to three cycles after ``rfm_kept_q`` is set, so ``settle_q``
keeps the lead from being judged done until then. While the lead runs the
engine asks for nothing unless a refresh is forced, which goes first as
before, with the RFM's banks still held.

The lead is outside the scheduler's forced wait, so the bound of
``a_forced_refresh_placed`` is unchanged. It does lengthen an RFM, because the
write recovery of the last WR now starts at the end of the lead. The refresh
checker asserts that the block output is the RAA maximum, the refresh hold
and ``rfm_hold``, that an RFM request finds its banks held, and that it
comes only after the lead since the last placed ACT reported to its banks.

The engine serves the tracker whatever ``RH_CTRL.ENABLE`` says, so a row that
was hot when software cleared it still gets its RFM and its ACTs do not wait
for good. The RAA source is off while ``ENABLE`` is clear.

**Dones.** The scheduler registers the request and places from that copy, so
a done in cycle *d* belongs to the request that the engine drove in *d* - 2.
The engine keeps its last two requests and looks at the older one at each
done. A REF done pays the debt and moves the round as before. An RFM done
lowers the counts, leaves the debt and the round alone, and is reported to the
tracker on ``ref_rh_rfm_o`` (``mch_rfm_t``: ``all_bank`` and ``bank`` as
placed, ``bg`` 0) as a pulse in *d* + 1. No RFM is requested in the five
cycles after any done, so the first new RFM request is driven in *d* + 6 and
the engine looks at ``rh_ref_rfm_req_i`` again from *d* + 5. By then the over
flags show the lowered counts, and the tracker, which saw the RFM in *d* + 1,
must have released its row and moved its request, four cycles later. Without
the pause the old request would fetch a second, useless RFM.

**ACT hold ahead of a forced refresh.** A row opened shortly before a tick
that forces a refresh is closed again by the refresh before its RD can go,
because from two cycles after the tick the force stops column commands to
the banks it must close. Such an ACT costs the refresh up to ``T_RAS`` and
wastes the ACT. So the engine times the ticks itself and holds new ACTs to
the banks of a refresh that the next tick will force, or that is forced
already, in ``ref_sched_act_block_o`` beside the RAA maximum. It counts the
cycles since the last tick and keeps the length of the last interval, which
varies by at most one cycle because the tick keeps its remainder.

The lead comes from the programmed ``T_RCD``. An ACT placed in cycle *a*,
in any of slots 0 to 2, has its RD placed in *a* + ceil(``T_RCD``/4) at the
earliest. The engine registers that lead plus one as ``hold_ahead_q``
(``T_RCD`` + 7, shifted right by two), and while the debt is at least the
limit less one it computes the hold from ``hold_ahead_q`` cycles before the
predicted tick. The hold is registered, and the scheduler registers it again
with its other held bits, so stage 2 holds ACTs from ceil(``T_RCD``/4) - 1
cycles before the tick. Every ACT placed before that can have its RD by the
cycle after the tick, the last one that the force lets through. The extra
cycle covers a tick that comes one cycle early. At the reset ``T_RCD`` of 26
nCK the lead is 7, and at 80 nCK it is 20. When the tick is on time, the
ACTs of the first held cycle could still have made it, and so could one in
slot 0 of the second when ``T_RCD`` is 1 or 2 above a multiple of 4, so they
wait for the refresh without need.

From the cycle after the debt reaches the limit the hold follows the force
and stays until the refresh is done. For REFab it holds every bank, which
the force holds anyway. In same-bank mode the REFsb of a forced round follow
each other's done without a tick, so the engine holds every bank index from
the round's next REFsb to index 3, ahead of the tick and while forced, and
an index leaves the hold with its own done. Without that, at a ``T_RCD`` of
80 nCK an ACT to index 1 placed in the cycle of the tick waits 20 cycles for
its RD, and the forced REFsb 1 that follows the done of REFsb 0 can close the
row first. Before the force the hold ends one cycle after the tick, or one
cycle after the predicted tick plus one if the tick is late, so it lasts at
most ceil(``T_RCD``/4) + 3 cycles (10 at the reset timing). Until two ticks
have been seen after ``CTRL.REFRESH_EN`` is set nothing is predicted and an
ACT can still be wasted, and so can one in the interval after a write of
``T_REFI``.

The lead assumes that the RD can go as soon as ``T_RCD`` allows. A WR placed
just before the row is ready keeps the RD out for the write-to-read
turnaround, which at the reset timing is longer than ``T_RCD``. The
scheduler avoids this by not changing mode while rows just opened for the
side it leaves wait for a column command (see Scheduler and tracker). An
aged WR at the head is exempt, so a row opened a few cycles before it takes
write mode can still be closed unused. Only a lead of
ceil(max(``T_RCD``, ``T_CWL`` + 8 + ``T_WTR_L``)/4) + 1 cycles would cover that
case, and the Interface Specification states the shorter one.

The refresh checker asserts that the scheduler places no ACT to a held bank
(the ACT report comes three cycles after the hold), that the hold covers the
banks still to be refreshed, that it is set in every cycle after a forced
one, that before the force it lasts at most ceil(``T_RCD``/4) + 3 cycles,
and that a tick within a cycle of its prediction finds it in place for at
least ceil(``T_RCD``/4) cycles.

A forced refresh never waits for a column command. A RD that waits for a
return slot (the link's response ready held low) or for read mode (an aged
write at the head) would otherwise keep the refresh waiting for ever, and
ticks would be lost. The scheduler's checker asserts that a forced request
is placed within ``FORCE_PIPELINE`` (8) + ceil((max(``T_RFC``,
``T_RFCSB``) + ``T_RAS`` + ``T_RTP`` + ``T_CWL`` + 8 + ``T_WR`` +
``T_RP``)/4) cycles of running, 169 at the reset timing, whatever the queues
and return slots hold. Only init, a hold and a stall from the sequencer
restart the count. When a tick forces a refresh while an RFM waits, the
request turns from the RFM to the refresh without dropping. The refresh is
then counted from that cycle like a new request, and the RFM is counted
again when it is asked for after the refresh. Note that one count over both
would leave the refresh only what the RFM had not used of the bound, which
is 14 cycles at near-zero timing.

Here is an example with the reset values (``initial_threshold`` 32,
``max_threshold`` 96, ``ref_decrement`` 16) and ``RFM_ALL_BANK`` clear. Bank 1
of bank group 3 takes its 32nd ACT, reported in cycle 1000. Its count is 32 in
1001, it is over in 1002, and the RFMsb of bank index
1 is chosen in 1002. Bank 1 of every bank group is held from 1003, and the
lead of 21 cycles counts from the report in 1000, so the RFMsb request is
driven in 1023 if no other ACT to index 1 was reported meanwhile. The
scheduler closes bank 1 of every bank group that has it open and places the
RFMsb, say in 1040, which is also the cycle of the done. The counts of the
eight banks of index 1 drop by 32 in 1041, the tracker sees the RFM on
``ref_rh_rfm_o`` in 1041, and the next RFM can be requested from 1046.

The scheduler holds ACTs to a bank while its count is at maximum, so a placed
ACT never finds a count at or above ``max_threshold``, and the count passes it
only through ACTs of an alert recovery. The RFM that such a bank asks for
lowers it again. ``ref_decrement`` is a register value, not derived from the
threshold, so no divider is needed.

**Worst read under forced refreshes.** The failed-subchannel cases of
``sub_failed_default`` ask that every read of the serving subchannels is
answered within 800 cycles while they run at a debt limit of 1 and a
``T_REFI`` of 1,600 nCK, so each of them is closed by a forced REFab every
400 cycles. Their reads go to six banks per subchannel (bank groups 0 to 5 of
one bank index, a row per host), so nearly every access is a row miss and
each bank gives one line per ``T_RC``. We budget the worst read term by term
at those settings and the reset timing, and ``SCHED_AGE_CAP`` is the term we
choose:

.. list-table:: Worst read of the failed-subchannel cases
   :header-rows: 1

   * - Term
     - Cycles
     - Derivation
   * - Arbiter, behind a full read queue
     - 195
     - Each entry that leaves is granted to the next host in round-robin
       order, and a round can give the 15 other hosts 4 lines each
       (``HOST_QUANTUM``). Six banks give six lines per ``T_RC`` (19.5
       cycles), so 60 grants take 195 cycles.
   * - ``SCHED_AGE_CAP``
     - 160
     - The reset value
   * - Aged backlog
     - 117
     - Up to 31 older entries aged before it, each a row miss, six banks at
       a time: ceil(31/6) x 19.5
   * - Forced refreshes
     - 276
     - A read under 800 cycles meets at most two ticks. Each refresh waits
       ``T_RAS`` for its close, since the ACTs are held ahead of the tick,
       then ``T_RP`` and ``T_RFC``: (52 + 26 + 472)/4 = 138. The hold
       starts ceil(``T_RCD``/4) - 1 = 6 cycles before the predicted tick
       and the close waits ``T_RAS`` from the last ACT before it, so a held
       read fits the same term
   * - Own row miss
     - 26
     - ``T_RC`` from its bank's last ACT, then ``T_RCD``: (78 + 26)/4
   * - Read return
     - 20
     - The RD retires ``REPLAY_WINDOW`` (16) cycles after it is driven, its
       line has arrived by then, and the response follows
   * - Total
     - 794
     -

In same-bank mode the hold covers the rest of a forced round, and a held read
waits for the close, three ``T_REFSBRD`` and ``T_RFCSB``, (52 + 26 + 3 x 48 +
208)/4 = 108 cycles and a few of issue, less than a REFab. Without the cap the
terms add up to 634 cycles, so ``SCHED_AGE_CAP`` can be at most 165 for a
read under 800 cycles. The cap also has a floor. In the utilization target
(``make test``, ``top_default.test_target_utilization``) the queues are full,
so entries age there too, and aged entries go first in either mode. With the
reset value changed for each run, the data buses were busy 90.8% of the
cycles at a cap of 160 and 91.1% at 256 and 512, but only 74.5% at 128,
against the 80% required, and we have not analysed that loss further. We
reset the cap to 160, which leaves 6 cycles of the budget. At 512 the same
sum is 1,146. Note that the arbiter term holds only for a read that is its host's oldest for the subchannel when it
arrives. Each older request of the same host and subchannel still waiting
adds a round of 195 cycles, and the Interface Specification bounds the
arbiter's wait only through its age bound (1,060 cycles at the reset
``ARB_AGE_LIMIT``), which alone is over 800 and does not apply behind a full
queue. So the arbiter term is the one that does not close in general. The
ACT hold ahead of a forced refresh saves only the wasted ACT's ``T_RAS`` (13
cycles) per refresh. With both changes and the hold's lead taken from
``T_RCD``, the worst reads measured 639 cycles in
``test_failed_by_stuck_alert`` and 705 cycles in
``test_failed_by_retry_limit`` (``make test``, entry ``sub_failed_default``),
inside the budget of 794.

The PHY sequencer reports every ACT that it drives, with its host, as
``phy_act``, which feeds the refresh engine's activation counts and the
row-hammer tracker.

Row-hammer tracker
~~~~~~~~~~~~~~~~~~

``mch_rh_tracker`` (one per subchannel) keeps the space-saving tables of the
Interface Specification, section Row-hammer tracking. The table of a bank is
one word of a RAM behind ``mch_ram_1r1w``, 32 words deep, so an ACT report
reads one word, compares every entry with its row at once, and writes the
updated word back two cycles later. Rows that become hot go into a hot table
of ``RH_HOT_ROWS`` (4) entries in flops, which drives the holds, the RFM
request and the events. Placed RFMs release hot rows through the same
pipeline in cycles without an ACT report.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``regs_rh_cfg_i``
     - ``mch_rh_cfg_t``
     - ``enable``, ``rfm_all_bank``, ``limit``, ``clear_period`` in refresh
       ticks (0 never clears)
   * - ``phy_rh_act_i``
     - ``mch_act_report_t``
     - ACT driven on the DFI in this cycle, placed or replayed, at most one
       per cycle
   * - ``tick_rh_refresh_i``
     - logic
     - Refresh tick, one pulse per ``T_REFI``, common to all subchannels
   * - ``ref_rh_rfm_i``
     - ``mch_rfm_t``
     - Pulse for each RFM placed. An RFMab (``all_bank``) covers every
       bank, an RFMsb the bank index ``bank`` in every bank group
   * - ``rh_sched_hot_o``
     - ``mch_hot_rows_t``
     - Rows whose placed ACTs the scheduler must hold, entry *k* of the hot
       table in element *k*
   * - ``rh_sched_hot_full_o``
     - logic
     - A hot row waits for room. The scheduler holds every placed ACT of
       the subchannel
   * - ``rh_ref_rfm_req_o``
     - ``mch_rfm_t``
     - RFM wanted for the oldest held row
   * - ``rh_log_event_o``
     - ``mch_event_t``
     - One pulse per row that enters the hot table
   * - ``rh_regs_hot_o``
     - logic
     - Pulse with each event, for ``IRQ_STATUS.ROW_HAMMER`` and the event
       count

Table word
^^^^^^^^^^

An entry is 48 bits: row, count and reference, 16 bits each
(``RH_COUNT_W``). There is no valid bit, because a count is never 0 once an
entry is used, so an entry with count 0 is empty. The word of bank
{``bg``, ``bank``} is at that 5-bit address, and entry *i* sits in bits
48i + 47 to 48i of the word.

.. list-table:: Table sizes per subchannel
   :header-rows: 1

   * - ``RH_ENTRIES``
     - Word
     - RAM
     - Built from
     - Word flops in the pipeline
   * - 16
     - 768 bits
     - 32 words, 24,576 bits
     - 17 macros of 32 x 46
     - 2 x 768
   * - 4
     - 192 bits
     - 32 words, 6,144 bits
     - 5 macros of 32 x 46
     - 2 x 192

Both sizes are above the wrapper's flop limit, so both use the register-file
macros. The other state is in flops: 32 empty flags, a 2-bit generation, the
16-bit tick count, four hot-table entries of 27 bits with an age matrix, the
waiting row (31 bits) and the event register. The entry index is kept in 4
bits at any table size.

Update rule
^^^^^^^^^^^

For an ACT report of row *r*, entry *i* is a hit when its count is not 0 and
its row is *r*. At most one entry hits. With a hit, the chosen entry is the
hit. Without one, it is the entry with the smallest count, the lowest index
among equal counts, so the first empty entry when there is one. The chosen
entry becomes:

* row *r*;
* count *c* + 1, where *c* is its old count, or 65,535 if *c* is 65,535;
* reference *f* for a hit or *c* for a miss, lowered by one (not below 0)
  when *c* is 65,535, where *f* is its old reference after any release
  applied by the same operation (see RFM request and release).

For example, a miss on a word whose smallest count is 3 gives the new row
count 4 and reference 3, and a hit on an entry with count 10 and reference 2
gives count 11 and reference 2. The smallest count is found by comparing
every pair of entries at once (120 comparators of 16 bits at 16 entries):
entry *i* is the minimum when its count is below that of every lower entry
and at most that of every higher one. The pairs are compared in each source
word on its own, before the word is chosen (see Bypass), which takes 240
comparators. Each entry computes its incremented
count and lowered reference in parallel, so the chosen entry only selects.
Each entry also computes its count minus reference after a hit, and the rise
of the chosen row is registered with the new word, so the hot check needs no
subtraction. A new row always starts one above its reference, so a miss
registers a rise of 1 without waiting for the choice.

Pipeline
^^^^^^^^

An operation takes one slot of the pipeline. It is an ACT report when
``phy_rh_act_i.valid`` and ``enable`` are both set, and otherwise a release
(see RFM request and release) when one waits. For an operation issued in cycle *t*:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - What happens
   * - *t*
     - Issue
     - RAM read of the bank's word. The operation, its bank, row, host and
       generation are registered
   * - *t* + 1
     - Update
     - The word is taken from the RAM or a bypass. Releases of the bank are
       applied, the entries are compared with the row and the chosen entry
       is updated. The new word, the chosen entry's index and its count
       minus reference are registered
   * - *t* + 2
     - Write-back
     - The new word is written. For an ACT report, the hot check compares
       the registered rise with the limit, and the hot table and the event
       register are loaded at the end of the cycle
   * - *t* + 3
     -
     - The row is in ``rh_sched_hot_o``, the event and ``rh_regs_hot_o``
       are valid, and ``rh_ref_rfm_req_o`` names the row if it is the oldest
       held row

A row that an ACT report in cycle *t* makes hot is therefore in
``rh_sched_hot_o`` from cycle *t* + 3. A row that has to wait instead (below)
raises ``rh_sched_hot_full_o`` in the same cycle *t* + 3. The ACT was placed
in *p* = *t* - 1. The scheduler registers its held bits from these outputs,
so the first placement that it holds is in *t* + 5 = *p* + 6. ACTs start in
slots 0 to 2, so the next ACT to the same bank is placed in
*p* + ceil((``T_RC`` - 2) / 4) at the earliest, which is *p* + 6 or later
when ``T_RC`` is at least 23 nCK. The Interface Specification asks for 24.

Bypass
^^^^^^

The RAM is read before the write of the same cycle, so in cycle *t* + 1 the
word from the RAM lacks the updates of the two operations issued in *t* - 1
and *t* - 2. The update stage therefore takes, in this order of priority:

#. the registered new word of the operation issued in *t* - 1 (now in
   write-back), if it has the same bank and generation;
#. a copy of the word written at the end of *t*, kept one cycle, if it has
   the same bank and generation;
#. the RAM word, read as all empty if the bank's empty flag is set.

So operations on one bank can follow each other in every cycle. The choice
is made in the issue cycle, from the banks and generations of the two
operations ahead and the empty flag as it will be, and registered one-hot
with a copy for each entry, because one select flop would otherwise drive all
768 bits of the word. The choice is worked out for the ACT report and for
every hot-table entry at once, and the release pick only selects among them.
Both bypass words come from flops too. The count order is worked out from
the write-back word and from the RAM word directly, the written copy keeps
the order worked out for it in the cycle before, and the choice selects among
the three results, so the compares start from flops as well. The RAM is read in every cycle with an ACT
report or a released hot-table entry, whether or not a release issues, so
its read enable does not wait for the release pick.

Hot table and waiting row
^^^^^^^^^^^^^^^^^^^^^^^^^

Each hot-table entry holds a bank group, bank, row, the index of the row's
table entry at the time it became hot, and a state:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - Free
     - Can take a new row
   * - Held
     - Shown in ``rh_sched_hot_o`` and may be asked for
   * - Released
     - An RFM covering it was placed, its release has not been issued
   * - Issued
     - Its release operation is in the pipeline

The hot check in the write-back stage of an ACT report passes when the new
entry's count minus reference is at least the limit (0 taken as 1) and the
row is neither in a hot-table entry that is not free, whatever its state,
nor the waiting row. A row that passes enters the hot table or waits, by
these rules, applied once per cycle:

#. When the waiting register is full and a hot-table entry was free at the
   start of the cycle, the waiting row moves into the lowest free entry and
   its event is raised.
#. Otherwise, when the waiting register is empty and an entry was free, the
   row of the hot check enters the lowest free entry and its event is
   raised.
#. Otherwise, when the waiting register is empty or its row moves in this
   cycle, the row of the hot check takes the waiting register, with its host
   and entry index.
#. Otherwise the row is dropped. Its table entry keeps the count that made
   it hot, so the next ACT report of the row passes the hot check again.

At most one row enters the hot table per cycle, so there is at most one event
per cycle. A row enters held, or released when an RFM has already covered
it (see RFM request and release). ``rh_sched_hot_full_o`` is the valid flag of
the waiting register itself. For a row that takes the register in cycle *c*
it is high from *c* + 1 to the cycle in which the row moves in, so a held row
is in ``rh_sched_hot_o`` from the next cycle with no gap.

The event carries kind ``EVT_ROW_HAMMER``, the bank group, bank and row with
column 0, chip 0, syndrome 0 and the host of the ACT report that passed the
hot check. Its source is ``EVT_SRC_SCRUB`` when that report had its scrub
mark set and ``EVT_SRC_CMD`` otherwise. The mark travels with the host
through the pipeline and the waiting register. The event is valid for one
cycle, the first cycle in which the row is in the hot table.

RFM request and release
^^^^^^^^^^^^^^^^^^^^^^^

An age matrix (``mch_age_matrix``) orders the held entries by the cycle they
entered. ``rh_ref_rfm_req_o`` is valid while any entry is held and names the
bank group and bank of the oldest, with ``all_bank`` from ``rfm_all_bank``.
It is built from the hot-table flops with no register in between.

An RFM reported on ``ref_rh_rfm_i`` in cycle *r* moves every held entry of
the banks it covers to released at the end of *r*. From cycle *r* + 1 the row
is gone from ``rh_sched_hot_o`` and the request names the next oldest held
row or is low. The refresh engine may thus treat its request as taken until
the cycle after the report.

The same RFM also covers rows of its banks that are hot but not held yet,
because their ACTs came before it: the waiting row, in any cycle while it
waits, and a row made hot by an ACT report of cycle *r* - 2 or *r* - 1, which
is still in the pipeline in *r*. Such a row enters
the hot table in the released state, with its event, and asks for no RFM.
Without this, a row that waited behind four held rows would ask for an RFM
right after one that already covered it, and with ``rfm_all_bank`` that
costs the whole subchannel a ``T_RFC``.

A release operation sets the reference of the released row's table entry to
its count. It is issued in a cycle without an ACT report, for the released
entry with the lowest index whose bank differs from that of the operation in
the update stage (which claims it in that cycle anyway), and that entry
becomes issued. In its update stage any operation, ACT report or
release, claims every released or issued hot-table entry of its own bank.
For each one, when the table entry at the recorded index is not empty and
still holds the row, its reference is set to its count before the ACT's own
update. The claimed entries become free at the end of the update cycle.

With this, the ACT reports of cycles before *r* count before the RFM (their
ACTs are in the count that the reference takes), and those from *r* on count
after it, whatever order the operations took. The one exception is a row
that enters the hot table released after *r*: ACT reports of its bank
between *r* and its entry are covered by its release too. The DRAM timing
keeps placed ACTs of a bank away from an RFM that covers it, so only the
ACTs of an alert recovery can fall there. A row that was evicted from
its table entry while it was hot, or that came back at another index, is
not found, and its entry keeps its reference. That can only make the row hot
sooner.

Without ACT reports an RFM in cycle *r* frees the first released entry at the
end of *r* + 2, and a waiting row takes it at the end of *r* + 3. It is in
``rh_sched_hot_o`` from *r* + 4, unless the RFM covered it too. An
RFMab that releases four rows of four banks needs four operations, one per
cycle without an ACT report.

Clear
^^^^^

A tick counter counts ``tick_rh_refresh_i`` pulses. On a tick that brings it
to ``clear_period`` it returns to 0 and the tables are cleared. With
``clear_period`` at 0 it stays at 0, and a period lowered below the count
clears at the next tick.

The clear needs no pass over the RAM. Each bank has an empty flag in flops,
and a 2-bit generation counts clears. Every operation carries the generation
of its issue cycle. A clear in cycle *k* (the tick's cycle) advances the
generation at the end of *k* and sets all 32 empty flags at the end of
*k* + 1, after the operations issued up to *k* have read their words. An
operation of an older generation takes no bypass from a newer one and the
other way round, and only a write-back of the current generation clears its
bank's flag. So an ACT report in cycle *k* still counts in the old table, and
one in *k* + 1 finds an empty word. Two bits keep the generations of the three
operations in flight apart even when clears come in consecutive cycles. The
flags are set by reset, so the RAM needs no initial contents.

Enable
^^^^^^

With ``enable`` clear no ACT report is taken. Everything else goes on: the
hot table keeps holding and asking for its rows, RFMs release them, and a
waiting row moves in with its event. Reports already in the pipeline finish
normally.

PHY sequencer
~~~~~~~~~~~~~

``mch_phy_seq`` registers the scheduler's commands into the four slots,
launches write data at the WR's DRAM clock plus ``t_cwl``, and aligns read
beats into half bursts by each RD's expected return clock (``t_cl`` after the
RD). Encoded bursts arrive on ``wrp_phy_burst_i`` in WR issue order at most
four cycles after the WR's issue, which is why ``t_cwl`` must be at least 16.
The two halves of a burst leave on ``phy_rdp_half_o`` in consecutive cycles,
half 0 first. ``phy_retire_o`` reports every column command, in issue order,
once the replay window has passed over it. Before ``phy_init_done_o`` the
sequencer plays the init table and the scheduler is held.

For a RD issued in cycle *t* at slot *k*, half 0 leaves in cycle
*t* + 2 + ceil((*k* + ``t_cl``)/4) and half 1 in the next cycle. A column
command retires ``REPLAY_WINDOW`` cycles after it was driven on the DFI (a
window of 0 acts as 1), and later when refresh or mode-register commands fall
due in the same cycle or after a recovery. A RD also waits until its burst is
whole (see Lost beats below), so when the window is shorter than the read
latency the RD simply retires a little later. Write bursts are held in six
buffers, which is why ``t_cwl`` may be at most 48.

Alert recovery
^^^^^^^^^^^^^^

The sequencer and its neighbours build the Interface Specification, section
Command parity alerts, as below. The read return consumes a slot only after
its RD has retired, the queues release a write entry only after its WR has
retired and hold a WR until the older reads of its line have retired, and the
window is a FIFO that retires in order.

**Window.** ``mch_phy_window`` keeps every command of normal traffic, not only
RD, WR, refresh, RFM and MRW, and the closing PREab. An entry holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - Command (type, bank group, bank, and the row of an ACT, the column of
       a RD or WR, or the address and operand of a MRW)
     - 25
   * - DFI slot
     - 2
   * - Host of an ACT
     - 4
   * - Source, queue index and return slot
     - 11
   * - Cycles since the entry before it was driven, saturating at 511
     - 9
   * - Cycles since it was last driven
     - 9
   * - Closing PREab of a recovery
     - 1

That is 61 bits by 64 entries, 3,904 bits, so it stays in flops. Up to two
entries are pushed per cycle, at most one of them a column command. A cycle
without a column command can carry an ACT and a PRE.

The window retires in order, up to four entries per cycle, and at most one of
them may be a column command, because ``phy_retire_o`` carries one. Each
entry's age is a counter that is set to 1 in the cycle after the entry is
placed and counts up from there, wrapping at 512 as a difference of cycle
counts would. Every entry works out in every cycle whether it could retire
(its age has reached ``REPLAY_WINDOW``, and for a RD its burst is whole and
has lost no beats). Each of the four lanes at the head selects
that flag through a pointer of its own, the head plus the lane number, kept
in a register. The next pointers are prepared for every number of retiring
entries, so the retirement only chooses one of them, and the stop that comes
late from the alert pin masks the retirement last. The burst whose
second half the aligner cuts in this cycle is the one exception to flags made
from flops, because whether it is whole depends on this cycle's beats. Its
return slot comes from a register, so each entry also works out whether it
could retire if that burst is whole, and the window prepares the run and the
pointers both ways. The whole flag then picks one of the two, just before the
stop. The four
entries at the head retire from the front for as long as each is due and is
not a second column command. The first one that fails waits for the next
cycle, and so does everything behind it. In normal traffic this never delays
anything, since column commands are at least two cycles apart and fall due at
the same spacing. After a recovery it does. Take RDs driven in cycles 100 and 102
with a parity error on the second. Both are replayed, fall due while the
recovery is still closing, and would retire in the first cycle of the
resume. The first RD retires in that cycle, together with any ACTs and PREs
behind it that are due, and the second in the next. Retiring later than due
is always safe, because it only holds an entry or a return slot longer.

The fill level is held in two registers: ``count_q``, the level before the
previous cycle's retirements, and ``retired_q``, the number that retired in
that cycle. The retirement only loads ``retired_q``, so the lost-beat flags
and the PHY's valid bits reach no adder, and ``count_q`` is loaded from the
level and the pushes, both known early. The level itself is the difference of
the two. The compares that are needed early in the cycle (whether a lane holds
an entry, and the stall) are made from ``count_q`` for every value of
``retired_q`` and picked by it. The level is exact in every cycle, so the
window behaves at its ports as if it had one count register.

The retirement is registered, so the recovery lifts the window's stop in the
last cycle of the resume, one cycle before normal traffic starts. What pops
then retires in the first cycle of normal traffic, which is the first cycle
in which the retirement rule allows it. The specification allows four
entries a cycle, one of them a column command, so when more fall due at
once the rest wait for the next cycle in window order.

Without alerts the window holds the commands of the last ``REPLAY_WINDOW``
cycles, at most 48 at a window of 24. After a recovery it can hold more. The
backlog retires at least as fast as it was first driven, one cycle's commands
per cycle, but alerts that keep coming soon after each resume, each with a
retirement before it, can add a few commands and a closing PREab per round.
Two rules keep the window within its 64 entries.

First, a recovery whose last replayed entry is a closing PREab uses that one
as its close and pushes no new one, so closes never pile up. A chain of
faulty closes with nothing between them therefore adds nothing.

Second, the window raises ``phy_sched_stall_o`` while its fill level is above
56. The stall is one of the compares on ``count_q`` described above, picked by
``retired_q``, and the scheduler applies it where stage 2 loads stage 3, in
the same cycle. Here is how far the window can still fill once the stall is
up:

.. list-table::
   :header-rows: 1

   * - Step
     - Entries
   * - Count in the last cycle without a stall
     - 56
   * - Pair pushed in that cycle
     - 2
   * - Pair that stage 3 loaded in that cycle, pushed in the first stalled
       cycle
     - 2
   * - Closing PREab of a recovery that starts before the count falls
     - 1
   * - Total
     - 61

Stage 2's picks in a stalled cycle are dropped at the stage 3 register and
chosen again later. A forced refresh needs no room of its own, because its
PREab and REFab use the same two lanes as every other command and wait like
them. With the window at 64 the threshold could go up to 59. We keep 56, so
three entries are spare if the stall ever has to be registered for timing
(that costs two entries). The stall costs nothing when no alert comes and
every RD is whole by the time it falls due, because 48 is below 57.

A RD that waits for its burst also holds every command driven after it, so a
long read latency fills the window without any alert. Take the small build
(one host, ``QUEUE_DEPTH`` 8). Its queues bound only the column commands in
the window. A RD or WR keeps its read or write entry until it retires, and a
partial write's merge RD and a scrub's RD retire before the WR of their
entry can go out, so the window never holds more than 2 x ``QUEUE_DEPTH``
column commands, 16 at depth 8. No queue bounds the ACTs, PREs and refresh
commands in between. At a ``T_CL`` of 1,023 nCK a RD is whole some 260
cycles after it was driven, and with same-bank refresh forced every 32
cycles each refresh adds up to four PREsb and four REFsb, and then the ACTs
that reopen the banks of the queued requests. The small build then passes 56
as well (57 entries in ``make test``,
``replay_hold_small.test_replay_window_hold_no_alerts``). So no
bound below 56 follows from the queue depths, and the small build needs the
stall as much as the default build does.

The stall leaves the scheduler running. Its tracker keeps every bank open and
its timing counters running, the lookups and the drain mode carry on, and
only the stage 3 valid bits, the picked masks and the last bank group are
held back. The hold, by contrast, resets the tracker. The recovery drives its
own commands around the scheduler, so neither input can block a PREab, a
reopening ACT, a replay or a close. That matters because retirement stops
during a recovery, and a stall that also stopped the recovery would never
lift.

**Head state.** A table of 32 banks (open bit, row, and the host of the ACT
that opened the bank) follows the retiring commands, up to four a cycle: an
ACT opens its bank at
its row with its host, and PRE, PREsb and PREab close banks. It is the bank
state just before the oldest unretired command, which is what the reopen step
needs. Because the closing PREab is an entry of the window, the table stays
right across recoveries. The retiring commands are registered before they
update the table, so it follows them one cycle late. The recovery reads the
table only at its precharge, and nothing retires in that cycle or the one
before it (retirement stops from the alert on, and settle takes at least a
cycle), so the delay is never seen. The sequencer's checker asserts this.

**Guard.** One register counts the DRAM clocks until every command driven so
far allows any later command. Each driven command at clock *D* raises it to
*D* + q, with q from this table, computed from the timing registers into a
register per type. The values for the reset timing set are in the last
column.

.. list-table::
   :header-rows: 1

   * - Command
     - q in nCK
     - Reset
   * - ACT
     - largest of ``T_RAS``, ``T_RC``, ``T_RCD``, ``T_RRD_S``, ``T_RRD_L``,
       ``T_FAW``
     - 78
   * - RD
     - largest of ``T_RTP``, ``T_RTW``, ``T_CCD_S``, ``T_CCD_L``
     - 12
   * - WR
     - largest of ``T_CWL`` + 8 + ``T_WR``, ``T_CWL`` + 8 + ``T_WTR_L``,
       ``T_CWL`` + 8 + ``T_WTR_S``, ``T_CCD_S``, ``T_CCD_L_WR``
     - 80
   * - PRE, PREsb, PREab
     - ``T_RP``
     - 26
   * - REFab, RFMab
     - ``T_RFC``
     - 472
   * - REFsb, RFMsb
     - largest of ``T_RFCSB``, ``T_REFSBRD``
     - 208
   * - MRW
     - largest of ``T_MRD``, ``T_MRW``
     - 23

The guard is conservative across banks, which costs a few cycles per
recovery and nothing in normal traffic. A RD's burst is not part of its
distance. Settle and the failure wait for the read aligner to hold no
record, which covers the beats, and the closing PREab may go out while the
last replayed RD's beats are still coming, since the DRAM takes a PRE
``T_RTP`` after a RD. At the reset timing set the close can thus come
12 nCK after a RD replayed last, whose beats arrive 26 to 33 nCK after it.

The lanes driven in a cycle are registered in the guard before any
arithmetic: each lane's distance, its slot, and a flag that says whether the
distance reaches past the next cycle from that slot (q + slot > 4). The flags
of each type come from its distance register alone, so they are ready early
and the lane only selects one. In the next cycle the lane's reach (q + slot - 4) joins the count,
and the guard reads clear when the count is zero and neither flag is set.
This gives the same clear cycle as adding the reach at once, and it keeps the
recovery's lane choice and the additions out of one path.

**Settle.** The count only knows the distances that were in force when its
commands were driven. After a timing write in cycle *t* (``regs_guard_retime_i``
high) the guard therefore runs a settle of its own. The per-type distance
registers take the new values in *t* + 3, and the WR's in *t* + 4, so a
small counter (``settle_wait_q``) waits while the largest of the seven is
registered (``settle_distance_q``, new in *t* + 5). In *t* + 5 a second count
(``settle_count_q``) is loaded with its reach, as if a command of every type
had been driven in slot 3 of *t* + 5, and it then runs down like the main
count. Keeping it apart from ``count_q`` gives the same clear cycle as
raising that count. We register the maximum because the seven-way compare
followed by the reach and the count's load missed timing by 216 ps in one
cycle. From *t* + 1 until both are zero the guard is not clear and
``guard_seq_settle_o`` is high. That flag (``settle_q``) is registered from
the next values of the wait and the count, so the clear, which feeds the
recovery's step decision, gains only one flop input. The subchannel ORs the settle into the
scheduler's stall, and the recovery sees it through the clear. A second
write restarts the wait, and the load then replaces the count, which is
right because nothing has been driven since the first write. At the reset
values the largest distance is ``T_RFC``, so the count is loaded with 471
and the guard reads clear again in *t* + 124.

A recovery step that the recovery takes in *t* itself goes out in *t* + 1,
before the write acts, and the settle covers it like any command driven
before the write. So the guard does not need the flag in its own cycle, and
the register file's flop reaches only the scheduler's stall in *t*.

**Lost beats.** A RD at the head of the window retires only when it is due and
its burst is whole, and never while its slot is marked lost. The
sequencer keeps a whole flag and a lost flag per return slot. Both are
cleared when a RD with that slot is driven (placed or replayed). The aligner
reports a second half that it cuts with every beat valid and no unexpected
beat beside it, and the window takes the burst as whole in that cycle, so a
RD can retire in the cycle after its last beat. To keep that flag short, the
aligner holds its oldest record in a register in front of its record FIFO and
compares the record's assembly cycle one cycle early. The flag then starts
from that register, the half-burst state and the valid bits at the port.
The RD's slot, return slot and address are registered in the aligner before
the record is made, in the cycle in which the RD is driven, so the
recovery's choice of lanes and the two additions of the assembly cycle are
not in one path. A record thus reaches the FIFO two cycles after its lane
was chosen and spends at least a cycle there, which a ``T_CL`` of 16 nCK or
more always leaves time for, since its first half is cut at least five
cycles after the lane choice. The aligner counts the staged record as held,
so settle sees it. The whole flag holds this
from the next cycle on, and the lost flag is set when either half misses
beats. The aligner drops a burst whose first half
misses beats, but a second half with missing beats still follows its first
half to the decoder, which expects pairs. The lost flag keeps that line from
being used. Each half reports only the beats that it misses itself, because
every report is a beat error of its own and settle waits for the last one.
The second half of a dropped burst that arrives complete is therefore not
reported, and it does not make the burst whole. Because the window
retires in order, a lost RD holds back everything driven after it, so no
later read can be consumed with beats that slipped into its place.

There is no time-out for a RD that is neither whole nor lost, because no
such RD could use it. Every RD leaves a record, and the aligner cuts both
halves of every record in their cycles, because two RDs are at least one
burst (8 nCK) apart on the data bus, as DDR5 asks of ``T_CCD_S`` and
``T_CCD_L``. Each of the 16 beats is then valid or not. A beat that is not
valid marks the slot lost until the RD is driven again. With every beat
valid, the burst is whole unless an unexpected beat is flagged in the cycle
of its second half, and that beat stops retirement until the recovery's
precharge, after which the RD is replayed and its flags are cleared. So
``READ_MARGIN`` has no effect, and the register is kept only so that
firmware that writes it still runs.

A missing half (``align_seq_drop``) or a lane that no half took
(``align_seq_unexpected``) is registered as a beat error, together with the
address of the aligner's oldest record. Each record carries the RD's DRAM
address, with the row taken from a table of the rows opened by every ACT
driven. An unexpected beat also stops retirement, until the next precharge,
because it may sit in any RD's half. Like every beat error, it counts only
from init done until the subchannel fails. The aligner flags it in cycle E,
the cycle after the beat, and that unregistered flag already holds back the
entries that would pop in E. They would otherwise retire in E + 1, from
which the Interface Specification (section Lost read beats) allows no
retirement. From E + 1 on, the registered beat error and a flag that holds
until the precharge keep retirement stopped.

The recovery does not act on a beat error at once. At the reset timing a RD
returns its beats about 9 cycles after it is driven, and the DIMM model
raises the alert of a faulty command 10 cycles after it, so the RDs that a
parity error drops are missed before the alert comes. Reacting at once would
stop traffic a cycle or two before the alert and change which commands are
replayed. Instead we keep two counters. The start counter is loaded with
``REPLAY_WINDOW`` by the first beat error after the last start, precharge or
alert, and later beat errors leave it alone. When it runs out with no alert
seen since, the beat error starts the recovery exactly as a registered alert
would, so the stop of normal traffic follows the first beat error. The
settle counter is loaded by every beat error, and settle waits for it, so
the precharge follows the last one. For example, a burst that slips by a
cycle gives a missing beat and then unexpected beats, and only the missing
beat dates the stop.

The recovery sees a beat error in cycle E + 1, as it sees an alert one cycle
late, so the start counter runs out in cycle A + 1 with A = E +
``REPLAY_WINDOW`` + 1, and the hold rises then. The window's retirement must
stop in cycle A itself, as the raw alert pin stops it for an alert, so the
recovery also raises the window's stop in the cycle in which the start
counter is at 1. Two flags record whether an alert or a beat error came since the
last precharge, and at the end of settle a beat error without an alert is a
PHY data error. It sets ``phy_error_o``, counts as a retry and pulses
``phy_log_event_o`` with kind 4 and the captured address. If that retry
reaches the limit, the recovery goes to failing instead of driving the
PREab, with F in the next cycle. The replay failure record can therefore
never share a cycle with the PHY data error record, and the recovery's
checker asserts it. Before init done a beat error only sets ``phy_error_o``.

Take a slip of back-to-back RDs of hosts 3 and 7, two cycles apart. Host 3's
first half finds its first lanes empty, so its slot is marked lost. Host 7's
first half is cut from host 3's late second half and may decode clean, but
host 7's RD sits behind host 3's in the window and cannot retire. A replay
window later the recovery starts, replays both RDs, and each slot gets its
own line.

**Sequence.** A small state machine runs the steps of the specification:
run, settle, precharge, reopen, replay, close, resume and failed. It is only
active after an alert, and the replay drives up to two commands a cycle at
their first spacing, so it is not a one-at-a-time engine where throughput
counts. The alert input is registered, so the sequencer sees cycle A in cycle
A + 1. In that cycle it raises ``phy_sched_hold_o``, holds retirement and
pulses ``phy_regs_alert_o``. The window's retirement is registered, so the raw
alert input also stops it in cycle A itself, and nothing leaves the window in
A + 1. The scheduler's commands of cycles A + 1 and A + 2
are still driven, and none after. Settle waits for the alert to be high, for
the guard, for the read aligner to hold no record and for the settle
counter of the beat errors. Reopen picks the lowest
open bank of the head state each time the ACT spacing allows, with the row and
host of that bank. Replay walks the window from its head with a pointer and a
gap counter. The two entries at the pointer are kept in read-ahead registers,
loaded in the cycle after the rewind and shifted by each replay, which also
reads the next ones, so the replay decision starts from flops rather than
from the 64-way read. Nothing is pushed during a replay, so the copies cannot
go stale, and the first replay comes two cycles after the rewind at the
soonest. The compare of the gap counter with the first entry's gap is also
made a cycle early, for each way the two can change, and registered. It reads each entry one cycle before driving it, in the cycle
where the scheduler would have placed it, so that the write path, the aligner
and the read return see a replayed command with the timing of an issue. Each
entry goes out in its own DFI slot. The first entry waits for the guard, and
its own gap is ignored. Every driven entry takes the current cycle as its
drive time. An alert in any step after settle goes back to settle with the
pointer at the head. The closing PREab is pushed into the window with its
gap, unless the last replayed entry was a closing PREab already, and the
hold drops once the guard after it has passed.

Every ACT that the sequencer drives goes out on ``phy_act_o`` in the cycle it
is driven. A placed ACT carries the host of its request, which the scheduler
passes along on its ACT lane (lane 1), and the scrub mark of
``sched_phy_act_scrub_i``. A replayed ACT takes the host from its window
entry and a reopening ACT from the head state, and neither carries the scrub
mark, because the Interface Specification gives source 2 only to the ACT
that the scheduler placed for a scrub.

Here is a recovery with the reset timing set, every command in slot 0. A RD
is driven in cycle 100, an ACT in cycle 101 and a WR to a third bank in cycle
103, the ACT arrives with a parity error, and nothing else is driven. The alert is low from
cycle 111 to 126 and the sequencer sees it high in cycle 128, when the guard
after the WR (clock 4 x 103 + 80 = 492) has long passed, so the PREab goes in
cycle 128. If two banks were open at the head, their ACTs go in cycles 135
(clock 540, at least 4 x 128 + 26) and 137. The guard after them puts the
replayed RD in cycle 157 (clock 628, at least 4 x 137 + 78), the replayed ACT
in 158 and the WR in 160. The closing PREab follows in cycle 180 (clock 720,
the WR's guard), and the scheduler places again from cycle 187.

**Timing writes.** The reopen gap (``act_wait_q``, loaded from the guard's
``act_gap_q``) and the gaps recorded in the window hold the distances in
force when they were taken. After a timing write the recovery therefore
takes every reopen and replay step only when the guard reads clear, as it
does for the first one (``guarded``). The flag behind it (``retimed_q``) is
a flop, so the step decision gains only an OR input. It is set from the
cycle after the write, held through the guard's settle and one cycle
beyond, and then kept as long as the window still holds an entry pushed
before the write.

The recovery cannot read the window's fill level, which comes late from the
retirement, so it keeps its own count (``held_q``) from the pushes and the
registered retirements (``retired_q``). It runs one cycle behind and never
below the window's, and the recovery's checker asserts that the two differ
by exactly the registered retirements. During the settle nothing is pushed,
so ``older_q`` takes ``held_q`` in every settle cycle and, from the end of
the settle, counts down by the retirements, which leave the window oldest
first. The flag drops when it reaches zero. Retirement stops during a
recovery, so the flag cannot drop in the middle of one.

Including the settle matters for the reopening ACTs, which never enter the
window. Take rows open in eight bank groups, an empty window, and
``T_FAW`` written from 32 to 64 while the reopens run two cycles apart. The
ACT taken in the write's own cycle loads ``act_wait_q`` from the old gap,
and without the settle in the flag the next ACT would follow it at the old
gap and break the new ``T_FAW``. With it, the next ACT waits for the end of
the settle, which is more than 64 nCK after every earlier ACT, and later
ones take the new gap, since ``act_gap_q`` is new from *t* + 3.

**Failure.** A counter of alerts since the last RD or WR retired fails the
subchannel when it reaches ``REPLAY_RETRY_LIMIT``, with A the first low cycle
of that last alert. Retiring ACTs, PREs and refreshes do not clear it. If the
closing PREab met a parity error every time, the rounds would retire only the
replayed ACTs and PREabs, and the subchannel would neither fail nor serve. A
counter of consecutive low cycles of the registered alert, counting only
after init done, fails the subchannel at the 256th, and for an alert that
went low in cycle A0 the sequencer sees that one in cycle A0 + 256, which
then takes the place of A.
The sequencer enters the failed state in cycle F, the first cycle at or after
A + 3 in which every RD driven so far has had its beats arrive or pass their
time and the read aligner holds no record. From F it raises
``phy_sub_failed_o`` for good, pulses the one ``phy_log_event_o`` record,
keeps ``phy_sched_hold_o`` high and drives nothing. The record names the bank
group and bank of the oldest unretired entry, or 0 for both when that entry
names no single bank or the window is empty. Dating the failure at F rather
than A matters, because the units that act on ``phy_sub_failed_o`` must not
see it while a RD of the subchannel can still land in a return slot.

**Init and reset.** After reset a counter holds the init table for 128 cycles,
and the table then starts only while the registered alert is high. 128 is
above the largest guard at the reset timing set (a REFab from slot 1 to 3
ends in its 119th cycle), so a REFab driven just before the reset has ended
in the DRAM before the first init command. During those 128 cycles the
read aligner also drops any beats, which belong to RDs driven before the
reset, without a PHY error. ``phy_init_done_o`` rises once
``REPLAY_WINDOW`` cycles have passed after the last entry's wait and the
registered alert is high. Waiting for the alert to end matters, because the
DIMM would drop the first commands of normal traffic while an init alert is
still low, and no recovery would replay them. An alert before init done only
pulses ``phy_regs_alert_o``, so ``ALERT_COUNT`` sees it, and starts no
recovery.

**Bound.** At the reset timing set the longest recovery is bounded as
follows, counted from the rise of the alert. It holds when every entry in the
window at cycle A was driven within the ``REPLAY_WINDOW`` cycles before it
and no timing write comes from the first of them to the resume.
An entry left over from an earlier recovery, due but not yet retired,
can carry a gap of up to a REFab guard into the replay and break it.

.. list-table::
   :header-rows: 1

   * - Part
     - Cycles
   * - Input register
     - 1
   * - Guard of a REFab driven in slot 1 to 3 (472 nCK)
     - 119
   * - ``T_RP`` of the PREab
     - 7
   * - 31 more reopening ACTs at 8 nCK
     - 62
   * - Guard of the last ACT (78 nCK)
     - 20
   * - Replayed commands with ``REPLAY_WINDOW`` at 16
     - 18
   * - Guard of a replayed REFab in slot 1 to 3
     - 119
   * - ``T_RP`` of the closing PREab
     - 7
   * - Total
     - 353

This is the bound that the specification gives.

**Interfaces.** These signals are new or change meaning:

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``phy_sched_hold_o``
     - sequencer, scheduler
     - High from cycle A + 1 (of an alert, or the delayed start of a beat
       error) until resume, and from F on for good. The scheduler places nothing while it is high, and
       its tracker closes every bank as before init.
   * - ``phy_sched_stall_o``
     - sequencer, scheduler
     - High while the window holds more than 56 entries. Stage 2's commands
       of that cycle are dropped, and the banks and timing counters are left
       as they are.
   * - ``regs_sub_retime_o``
     - register file, every subchannel (through the top)
     - High in the access phase of a write to a timing register other than
       ``T_CL`` and ``T_REFI``, from a flop loaded in the setup phase. The
       subchannel ORs it into the scheduler's stall and passes it to the
       guard.
   * - ``phy_sched_settle_o``
     - sequencer, subchannel
     - The guard's settle, from the cycle after ``regs_sub_retime_o`` until
       the largest new distance has passed. ORed into the scheduler's stall.
   * - ``phy_wrp_replay_o`` (``mch_wbuf_idx_t``)
     - sequencer, write path
     - A replayed WR's write queue index, one cycle before it is driven (the
       cycle in which the scheduler would have issued it). The write path
       reads and encodes the line as for a WR issue, and the burst comes
       back on ``wrp_phy_burst_i`` in drive order.
   * - ``phy_rdp_replay_o`` (``mch_ret_replay_t``)
     - sequencer, read path
     - A replayed RD or merge RD's return slot, one cycle before it is
       driven. The read return clears the slot's present flag in that cycle,
       and the sequencer clears the slot's whole and lost flags.
   * - ``phy_retire_o`` (``mch_retire_t``)
     - sequencer, queues and read path
     - Type unchanged. At most one column command (RD, WR or merge RD) per
       cycle.
   * - ``phy_act_o`` (``mch_act_report_t``)
     - sequencer, refresh engine and row-hammer tracker
     - Every ACT driven, placed, reopening or replayed, with valid,
       replayed, bank group, bank, row and host, in the cycle it is driven.
       ``scrub`` is set for a placed ACT of the scrub entry.
   * - ``phy_sub_failed_o``
     - sequencer, queues, read path, write path, arbiter (through the top),
       registers, scrubber and refresh engine
     - Level from F, cleared only by reset.
   * - ``phy_regs_alert_o``
     - sequencer, registers
     - One-cycle pulse per alert (falling edge of the registered alert),
       also before init done.
   * - ``phy_log_event_o`` (``mch_event_t``)
     - sequencer, error log
     - The replay-failure record (kind 3, source 3, bank group and bank of
       the oldest unretired command, chip 0, host 0), a one-cycle pulse at F,
       and each PHY data error record (kind 4, source 3, DRAM address of the
       RD concerned, chip 0, host 0), a pulse at the end of settle.

A line with missing beats is never consumed, so it makes no error-log event.

**Failed state.** At F no RD of the subchannel is in flight, and the read path
lets the decoder drain its last lines. After that the queues answer their
reads one per cycle. A read whose forward has already read its write buffer
line finishes normally with OK, and so does a read whose RD retired before
the alert, since its line is in its slot. Every other read is answered
POISON:

* A read that has a return slot (its RD was driven but has not retired) is
  answered through that slot. The read return marks it present, poisoned and
  retired.
* A read with no slot is handed to the read return on
  ``queue_rdp_poison_valid_o`` with its host and tag. The read return gives
  it the lowest free slot from the same pick as the forward claim, marked the
  same way, and the queues wait for ``rdp_queue_poison_ready_i``.
* The queues and the read return act on the failure eight cycles after the
  flag rises, which lets the scheduler pipeline and the decoder drain. A
  slot answered without a line sends a zero line, never the stale line of an
  earlier read in its buffer place.
* A read that waits for the merge of a partial write is answered POISON like
  the others. The merge is dropped only after every read that counts on it
  has been answered or has given up its count, so no write entry is reused
  while a read counts on it.

The queues stop offering candidates to the scheduler from the cycle after F,
from a registered copy of the failed flag, because that flag comes late from
the recovery and the candidates feed the whole of stage 1. Nothing is lost in
the cycle between, since the recovery has held the scheduler from its start.

A read that is not yet forwarding gives up its count on a write entry when the
queues take it for its POISON answer, one read per cycle from F and oldest
first, and not when the answer leaves. The answer never reads the write
buffer, and a return slot for it may have to wait for the port's data channel,
which must not hold the write entries.

The same holds for a forward that the read return has not accepted when the
failure settles. It may be waiting for a free slot, and while every slot waits
for a held data channel it would keep its count on the write entry for as long
as the channel is held. The read return starts no claim from the settle cycle
on and drops a claim in progress at the end of that cycle, whose slot it never
marked busy. It may still accept a buffer read in the settle cycle itself,
which keeps the failed flag off the accept, a path that is already long
because the write buffer's read port gives way to the WR data of an issue. A
forward accepted by then has its line in its slot within four cycles and
leaves with it. A buffer read that the write buffer refuses in the settle
cycle, because a merge takes the read port, is withdrawn with the claim. In
the cycle after the settle the read queue takes back a request that is still
waiting and puts its read in the POISON state, still linked, and from then on
it is unlinked and answered like a read that waited for its forward. For
example, with the data channel held, 21 lines in the return path and a read
forwarded from a write that waits behind an older RD of its line, the forward
is taken back at F + 9, and the read leaves POISON once the channel moves
again.

A merge RD or scrub RD that was driven before F still leaves its return slot,
with a poisoned line when its RD had not retired. The scrub entry waits for
its line, but a host write entry does not. Once the failure has settled, the
write queue drops a merge whose RD is out just as it drops one whose RD never
issued, as soon as no read counts on the entry. Waiting for the lines would be
too slow, because the read return hands them over one by one from about F + 18
and the merge unit takes one every second cycle. With six such entries on the
small build the last merge done comes at about F + 28, past its bound of
F + 24.

A line that arrives after its drop does no harm. It is written into the
buffer line of its entry while that is still held, of a free entry, or of a
write inserted after F. No forward or merge reads any of these lines once
the subchannel has failed, because the forward and merge picks are masked
and inserts from F on never link, and a write inserted after F is never
issued. The merge done then names an entry in ``MG_FULL``, which ignores it,
and the write-back still raises the write block, so it never meets an
insert's data write. The write-queue checker records these owed lines and
accepts a DRAM merge done only for an entry that waits for it or owes a
line.

The entries queued at F are released one per cycle as soon as no forward or
buffer merge counts on them. At depth 32 the 31 host entries ask from the
settle at F + 8 and the last is free by F + 39. When reads still count on
them, the read queue hands back those counts one per cycle from F + 9, oldest
first, and the last entry is free by F + 44. Both are within the bound of
F + 48 (F + 24 on the small build, where the same count gives F + 20).

A write that arrives after F would otherwise need a release of its own, and
one release per cycle cannot serve both groups. For example, at depth 32 with
31 entries queued at F and hosts that keep writing, each release lets a new
write in about five cycles later. By F + 48 the 31 entries and about 19 such
writes are due, which is 50 releases in the 40 cycles from F + 8. The write
queue therefore frees a write inserted from F on in the cycle after its insert
and reports nothing. The arbiter samples the failed flag in the insert cycle
for the ERROR completion anyway, and there it also registers a return of the
entry and the host cap, which its counts take as they take a release. The
entry is still taken for that one cycle, so that the failed flag stays off
the insert select and the line goes to a buffer line that no other entry
holds. The arbiter's count reaches the new free entry in the same cycle in
which the write queue frees it.

From F an insert is not compared with the queued writes and never becomes a
tail. A read inserted then is answered POISON through a free slot, with no
forward and no DRAM access. A write inserted then is completed ERROR by the
arbiter instead of OK and leaves its entry without effect, as described above.
A tail is cleared whenever its entry is released without its WR retiring, so
no later request can match a write that will never reach the DRAM. Inserts
go on as before, so the arbiter's counts of free entries and host caps keep
moving.

Every read of a failed subchannel leaves within ``QUEUE_DEPTH`` + 39 counted
cycles of F, or of the cycle after its grant if that is later, where a
counted cycle has the port's data ready high and hands over no response of
the other subchannel of the port. A read entry is freed when its answer is
handed to the read return, not when its response leaves, so while the
port's data channel is held, younger reads enter the queue behind reads
whose answers wait in their slots. Both picks therefore go oldest first once
the subchannel has failed. The read queue hands the oldest read in the
POISON state to the read return, by the age order that it keeps for the
scheduler, and the read return picks the oldest ready slot by an age matrix
over its slots, which records the cycle in which each slot was taken. Slots
leave round robin in normal operation. A read that still counts on a write
entry is unlinked first. The unlinks go oldest first as well, so no younger
read passes it, and the answers wait only for the one unlink of the oldest
read.

With these orders a read waits for at most the reads below, and each of
them takes one counted cycle at the port.

.. list-table:: Reads answered before a read of a failed subchannel
   :header-rows: 1

   * - Where
     - Reads
   * - Other entries of the read queue
     - ``QUEUE_DEPTH`` - 1
   * - POISON answer handed over and waiting for a free slot, whose entry is
       already released
     - 1
   * - Return slots
     - 16
   * - Read return FIFO and the line picked into it
     - 3
   * - Output queue of the port's data channel
     - 2
   * - The read itself
     - 1
   * - Total
     - ``QUEUE_DEPTH`` + 22

A read queued at F also waits for its path to fill, in counted cycles in which
nothing of the subchannel can leave.

.. list-table:: Path of a read queued at F
   :header-rows: 1

   * - Term
     - Cycles
   * - The queues and the read return act on the failure (F to F + 7)
     - 8
   * - POISON state, hand-over, slot, slot pick, read return FIFO and output
       queue
     - 6
   * - Unlink of the oldest read, when it counts on a write entry
     - 1
   * - A forward still waiting at the settle, taken back one cycle later
     - 1
   * - The data channel's pick turns to the subchannel after a cycle without
       its line
     - 1
   * - Total
     - 17

The last term is zero while the response unit picks among the lines of the
same cycle. We allow it so that the bound still holds when that pick is
registered for timing, which offers the cycle to the other subchannel when the
failed one had no line in the cycle before. The sum is ``QUEUE_DEPTH`` + 39.
No forward claim can take a free slot ahead of an answer, because no claim
starts once the failure has settled. A read granted after F + 5 has a path of
10 cycles from the cycle after its grant (2 to its insert, 1 before the
POISON pick weighs it, 6 to the port and 1 for the data channel's pick), so it
leaves within ``QUEUE_DEPTH`` + 32. Once a path has filled, every counted
cycle hands over a response of the subchannel until the read leaves, because
each stage passes one line per cycle and the third place of the read return
FIFO makes up for its registered room. For example, at a depth of 8 a read
can find 21 lines in the slots and FIFOs, one answer waiting for a slot and 7
other reads in the queue, and it then leaves as the 30th. The bound checker
of the top level asserts the bound in every simulation, and also that no more
than ``QUEUE_DEPTH`` + 22 reads of one subchannel are outstanding.

The read queue's unlink and POISON picks are registered for timing. Each
reduces the age matrix one cycle ahead, over the reads as they will stand in
the next cycle, and its grant is the registered result masked with the reads
that are still eligible. The reduction leaves out the read granted in its own
cycle, so the register holds the next oldest read and the queue answers one
read per cycle. Without that, the stale result would name the granted read
again, and the mask would let through only one answer every two cycles. A read
whose unlink is granted counts as unlinked in the POISON pick's reduction of
the same cycle, and the reads that the settled failure moves to the POISON
state join both reductions in the cycle that moves them. A read queued at F is
therefore unlinked and answered in the same cycles as with an unregistered
pick. A read inserted after F joins one cycle after its insert, because its
place in the age matrix is written by the insert. The source, host and tag of
the granted read are an AND-OR of the entries with the one-hot grant, and the
pick's checker asserts that the registered result is one-hot.

We form the read return's oldest pick beside its round robin, and the failed
flag only chooses between the two, so the age matrix does not sit in front
of the round robin on the way to the line RAM's read address. This works
because every busy slot is in the age matrix, so there is an oldest ready
slot whenever there is a ready one, and because a failure lasts until reset.

The scrubber starts no scrub of a failed subchannel and drops one in
progress, which pulses the scrub done status and counts in ``SCRUB_COUNT``.
The refresh engine adds no tick to the subchannel's debt, counts nothing in
``REFRESH_LOST`` and asks for no refresh.

Patrol scrubber
~~~~~~~~~~~~~~~

``mch_scrubber`` walks the rows from ``row_first`` to ``row_last`` of the
subchannel's copy of the scrub settings with the column fastest, then the
bank group, the bank and the row, and wraps to ``row_first``. The row step
compares the row just finished with both ends of the range as they are at
that moment, so a
row that a ``SCRUB_ROWS`` write has left outside the range, below or above
it, goes on at ``row_first``. For example, with rows 2 to 3 changed to 5 to
6 while the walk is in row 2, the walk finishes row 2 and then scrubs row 5.
Stepping to the next row instead would take the walk through rows 3 and 4
first. With ``enable`` set and the
sequencer's init done, the period counter ticks every ``period`` cycles. It
reloads at its own tick and not at an insert, so a late start does not move
the ticks after it. A two-bit count holds the scrubs that are due and have
not ended, the one in the queue included. A tick raises it, the queue's done
lowers it, and a tick that finds it at 2 is skipped. The scrubber offers the
next address on the write queue's scrub port whenever the count is not zero
and no scrub is in the queue. The queue accepts an insert only in a cycle
without a host insert, so the offer may wait a few cycles. The walk moves on
at every accepted insert, also when the scrub is dropped. Clearing
``enable`` drops the count to what is in the queue.

The scrubber reports every scrub in the queue on ``scrub_queue_late_o``
(``busy_q``), and the write queue marks the scrub entry's WR and merge RD
candidates aged for as long as the entry is held. The scheduler treats them
like any aged entry, ahead of every entry that is not aged and across a read
or write drain. We first marked the entry aged only once the scrub was late.
Under a full load from every host a scrub was then served only after the
next tick had made it late, and it ended well into the next period.

Even aged from its placement, a scrub's end still moves with the load.
``SCRUB_COUNT`` counts a scrub when it ends, so a window of *W* cycles is only
sure to count floor((*W* - *s*) / ``period``) scrubs, where *s* is the spread
of the end after the due point. In
``scrub_log_default.test_scrub_period_under_load`` (period 64, 16 streaming
hosts) the due points lie exactly 64 cycles apart, every scrub is placed 1 to
5 cycles after its due point (up to 31 behind a running one) and none is
skipped, but the end comes 26 to 93 cycles after the due point. On subchannel
0 the window runs from cycle 917 to 3,425 and holds the due points 944 to
3,376. The scrub due at 880 ends at 915, just before the window, and the one
due at 3,376 has not ended when the window closes, so the count is 38 where
the test plan asks 39. To reach 39 at any phase the spread must be at most 4
cycles for a window of 2,500 cycles. That needs a bound on a scrub's
completion under load, which is a scheduler policy change that we have not
made.

Once the scrub settings were registered at the subchannel's inputs, the
same case counted 39, 39, 40 and 39 (``make test``), which meets the plan
with no margin. The spread is unchanged, so the count can fall to 38 again
with a small shift in the traffic.

A count of 2 with no scrub in the queue means the older scrub has seen the
next tick without being placed, and we call it late. The scrubber then
raises ``scrub_arb_block_o``, which leaves the subchannel as
``sub_arb_block_o`` and blocks every host insert to it. The block is the
combinational term ``running && late && !busy_q``, and nothing holds it. When
the subchannel's copy of ``enable`` clears (a cycle after software clears
it), init is lost or the subchannel fails, ``running`` falls and the block
goes with it in the same cycle. This matters because such
a scrub is never placed (the count is cleared, and a failed subchannel's
queue refuses the insert), and a block that waited for the placement would
keep the subchannel from every grant. Its requests would then hold their
hosts' credits and stop every host that streams to it.

The bound from late to placed follows from the arbiter's pipeline:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Scrubber
     - Arbiter and queue
   * - *t*
     - count at 2 and no scrub in the queue, block high
     - the pick of *t* is not masked
   * - *t* + 1
     - offer held
     - ``block_q`` set, no pick for the subchannel; the pick of *t* - 2
       inserts
   * - *t* + 2, *t* + 3
     - offer held
     - the picks of *t* - 1 and *t* insert
   * - *t* + 4
     - accepted at the latest
     - no host insert, the compare port is free

The queue accepts the offer in any earlier cycle without a host insert. The
scrub entry is always free here, because the scrubber's ``busy_q`` clears
only after the queue's done, which follows the release of the entry.
``late_placed_in_time_a`` in the scrubber checker asserts that the block ends
within ``WR_BLOCK_LEAD`` (4) cycles, by a placement or by the scrub no longer
being late and running. The block is one gate after flops and the enable
register, and the arbiter registers it, so the timing is not touched.

For example, at ``period`` 64 a scrub that falls due at cycle 1,000 is
normally placed within a few cycles. Should a host insert reach the
subchannel in every cycle until the tick at 1,064, the count is 2 in 1,065,
``block_q`` is set in 1,066 and the scrub is placed by 1,069.

A scrub is a partial write with an empty mask in the last write entry. Its RD
takes a return slot of kind ``RET_SCRUB``, and when the slot is consumed the
read return buffer reports the outcome on ``rdp_scrub_result_valid_o``. The
steps after that depend on the line:

.. list-table::
   :header-rows: 1

   * - Line
     - Steps
   * - Clean or poisoned
     - The scrubber sends a result without write-back and the queue frees
       the entry.
   * - Uncorrectable
     - As for a clean line, and the read path logs an event.
   * - Corrected
     - The line goes through the merge unit (``mch_merge_line_t.scrub``
       forces an empty mask) into the scrub entry's buffer line. On the merge
       done the scrubber sends a result with write-back, and the entry's WR
       becomes ready like any full write. The read path logs an event.

The queue pulses ``queue_scrub_done_valid_o`` when a scrub is dropped, freed
after its result, or after its WR retires, and this pulse is the subchannel's
``scrub_done`` status. The scrubber holds no second scrub until then.
``queue_scrub_busy_o`` is the scrub entry's valid bit, so it covers every way
the entry is released (write-back retired, no write-back, cancelled, flushed
after a failure) and stays set through a replayed write-back WR. It is the
subchannel's ``scrub_busy`` status and clears one cycle before the done pulse,
so ``SCRUB_COUNT`` has counted the scrub one cycle after the bit clears.


Write path
~~~~~~~~~~

``mch_write_path`` holds the write buffer, the merge unit and the RS encoder.
The write buffer stores line, byte mask and poison per write entry. Its write
port takes the insert's line (mask forced to all ones for a full write) and
merge write-backs, which have priority and are announced on
``wrp_arb_wr_block_o``. Its read port serves, in order of priority, the line
of a WR (read in the issue cycle), merge reads and forward reads. A merge takes
its old line from the read path (``rdp_wrp_merge_line_i``) or from another
write buffer line (``queue_wrp_merge_req_i``), merges under the byte mask,
writes the full line back, and reports ``wrp_queue_merge_done_o``. An
uncorrectable old line or a poisoned source makes the merged line poisoned.
A corrected scrub line arrives on the same input with ``scrub`` set, and the
merge then ignores the mask and poison bit of the scrub entry's buffer line,
because the previous scrub's write-back left a full mask there.

Read path
~~~~~~~~~

``mch_read_path`` holds the syndrome stage, the decoder and the read return
buffer of ``RET_SLOTS`` (16) lines. Each half burst's syndromes are computed as
it arrives, and the decoder is a fixed-latency pipeline at four codewords per
cycle. A return slot is
consumed only after its RD has retired: a host read leaves as a data response,
a merge line goes to the write path. Forwards take a free slot, read the write
buffer through ``rdp_wrp_fwd_rd_o`` and report ``rdp_queue_fwd_done_o`` once
the line is in the slot. A slot used for a forward is removed from
``rdp_sched_ret_free_o`` at least three cycles before the write buffer read,
so it can never meet an RD issue.

Each burst decodes in the mode of the cycle in which its first beat arrived,
because ``FAILED_CHIP`` applies to bursts whose first beat arrives after the
write. ``FAILED_CHIP`` stays live from the register file, so a write (or an
error-log mark) whose access phase is in cycle *t* is seen from *t* + 1, and
a burst whose first beat arrives in *t* + 1 or later takes the new mode. Half
0 reaches the syndrome stage one cycle after the aligner cuts it, and the cut
comes in the cycle of the first beat, or one cycle later when the half
straddles two cycles of lanes (a RD whose ``T_CL`` plus slot is not a
multiple of four). The aligner marks such a half (``straddles``), and the
syndrome stage keeps ``FAILED_CHIP`` of the last two cycles and takes the
older value for a straddling half. Half 1 keeps the mode of half 0, and the
mode goes to the decoder beside the syndromes. For example, with
``FAILED_CHIP`` written in access phase 831, a straddling burst whose first
beat came in 831 reaches the syndrome stage in 833 and takes the value of
831, the old mode, while one whose first beat came in 832 takes the new one.

Consumed lines go through two output FIFOs of three entries, one for data
responses and one for merge lines. A slot is picked only while its FIFO has
room, and that room is registered from the counts of the cycle before, so the
pick starts from flops. The registered room leaves out the pop of its own
cycle, and the third entry makes up for it, so one line per cycle still goes
through while the consumer takes one per cycle.

The decoder outcome of each line (status, chip, whether the failed chip was
decoded as an erasure, and the syndromes of the first codeword whose
syndromes are not both zero) is stored with the line's high half, and a
forward stores a clean outcome. When a slot is consumed, the read return
buffer raises one ``mch_event_t`` on ``rdp_log_event_o`` two cycles later if
the line came from DRAM and was uncorrectable, or was corrected without the
failed chip's erasure. Events are taken at consumption rather than at
decoding, because a RD replayed after an alert is decoded again but consumed
once. The source is the slot kind, the host is that of the read or partial
write (0 for a scrub), and S0 and S1 are the syndromes at alpha and alpha^2.
These events are the subchannel's ``sub_log_event_o``, at most one per cycle.

The encoder hands a WR's burst to the sequencer exactly two cycles after the
issue. The syndrome stage takes one cycle and the decoder two, for every line,
clean or corrected, so correction adds no latency. A merge raises
``wrp_arb_wr_block_o`` in the cycle its last buffer read is granted, writes back
``WR_BLOCK_LEAD`` (4) cycles later and reports done one cycle after that.

Shared units
------------

Error log
~~~~~~~~~

``mch_error_log`` takes ``sub_log_event_o`` (``mch_event_t``) from every
subchannel. A subchannel sends at most one event per cycle, valid for one
cycle, and the log never pushes back. The log registers each event on entry
and then does two things with it in the same cycle: it counts a corrected
event in the chip's counter, and it pushes the event, tagged with its
subchannel as an ``mch_record_t``, into that subchannel's event FIFO
(``mch_fifo``, ``EVENT_FIFO_DEPTH`` entries). Counting ahead of the FIFO
means that a corrected line is counted even when its event is dropped.

Command events carry no data and come on two more inputs per subchannel:
``sub_log_replay_event_i`` from the sequencer (the replay failure, once per
reset, and PHY data errors) and ``sub_log_rh_event_i`` from the row-hammer
tracker. Both are registered the same way, and every event of the three inputs
becomes a record through one function. The command FIFO is an ``mch_fifo`` of
two entries with two push ports. The sequencer's event is on port 0 and takes
the first free entry when both come in one cycle, so with one entry free the
row-hammer event is the one dropped. Room is counted before the pop of the
same cycle. The subchannel has no FIFO of its
own for these events. A read event and a command event of one subchannel in
the same cycle are both kept, and command events never reach the chip
counters.

A round-robin pick (``mch_rr_pick``) pops at most one event per cycle from the
FIFOs into the line stage, and the next cycle pushes it into the record
queue (``mch_fifo``, ``RECORD_DEPTH`` entries). The pick runs over
2 x ``NUM_SUBCH`` FIFOs, the read event FIFOs of subchannels 0 to
``NUM_SUBCH`` - 1 at indices 0 to ``NUM_SUBCH`` - 1 and their command event
FIFOs above. A queue entry (``mch_record_entry_t``) is the 62-bit record and
its 34-bit line address, and 32 of them are 3,072 bits, so the queue is built
from flops and not from the RAM wrapper. A full FIFO drops the new event and
counts it in the subchannel's overflow count, which can thus rise by three in
one cycle (a read event, a replay failure and a row-hammer event). A full
record queue drops the record and counts it in the lost count. Both counts
saturate. Software pops the queue through ``RECORD_POP``.

The threshold compare runs one cycle after the count, on the registered
count, for every chip that was just counted. It fires when ``ERROR_THRESHOLD``
is not zero, the new count is at or above it and ``FAILED_CHIP[S].VALID`` is
clear. Since only an increment starts the compare, a threshold lowered below an
existing count marks the chip at its next corrected line, not at once. The mark
(``log_regs_mark_o``) leaves a flop in the cycle after the compare, so that
neither ``ERROR_THRESHOLD`` nor ``FAILED_CHIP`` reaches an output of the log
in the same cycle. Because the mark comes a cycle late, the register file
writes it only while ``FAILED_CHIP[S].VALID`` is still clear. A second chip
of the same subchannel whose compare comes in the cycle after the first is
then not written over the first.

.. list-table:: Error log timing, event driven by the subchannel in cycle *t*
   :header-rows: 1

   * - Cycle
     - What happens
   * - *t* + 1
     - Event registered, chip counter and event FIFO updated at the end of
       the cycle
   * - *t* + 2
     - Threshold compare, event popped from its FIFO into the line stage if
       it wins the round robin
   * - *t* + 3
     - Mark at the register file, line address picked and record pushed into
       the queue at the end of the cycle (a cycle later if a ``MAP_SEL``
       write landed at the end of *t* + 2)
   * - *t* + 4
     - ``FAILED_CHIP[S]`` holds the mark and ``IRQ_STATUS.CHIP_FAILED`` is
       set, ``IRQ_STATUS.RECORD`` set and the record visible in
       ``RECORD_INFO`` if the queue was empty

A write to ``CHIP_ERRORS[S][c]`` in the cycle in which that counter counts an
event leaves the counter at 1, so the event is not lost.

Line address
^^^^^^^^^^^^

The record gets its line address in the line stage, from the ``MAP_SEL``
value that is in force in the cycle in which it enters the queue. A search
of 30 fields for each of 34 line bits is too deep to put in front of the
queue write, so we split it. A table holds, for every line bit, the lowest
field whose select equals that bit and a flag that some field selects it. The
channel field takes no part with one channel. The table is rebuilt from
``MAP_SEL`` in every cycle in which it is stale, and the line stage then only
picks one of the record's 30 field bits for each line bit (a 30:1 multiplexer
on the table entry). The field bits are the channel (the upper bit of the
subchannel index), the subchannel (its lower bit), bank group, bank, row and
column, in ``MAP_SEL`` field order.

The register file sends ``regs_log_map_write_i`` in the cycle in which a
``MAP_SEL`` write lands, so the table is stale in the next cycle, and it is
stale in the first cycle after reset. A record in the line stage in a stale
cycle waits there, and the pick pops nothing in that cycle. A write of
``MAP_SEL`` thus delays the next record by at most one cycle.

For example, with the two-channel reset map a record of subchannel 3 for
bank group 5, bank 2, row 0x123 and column 0x41 gets line address 0x48E837.
Bits 1 and 0 come from the subchannel index (channel 1, subchannel 1), bits
4 to 2 from the bank group, bits 11 to 5 from the column, bits 13 and 12 from
the bank and bits 29 to 14 from the row. Line bits 30 to 33 are 0 because no
field selects them.

Registers
~~~~~~~~~

The register file is split over three modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Registers
   * - ``mch_regs``
     - The APB slave, the read mux, ``ID``, ``CTRL``, ``STATUS``, the
       refresh, scheduler, scrub, row-hammer and alert registers,
       ``FAILED_CHIP``, ``ERROR_THRESHOLD``, the timing registers,
       ``MAP_SEL`` and the init table
   * - ``mch_regs_host``
     - ``ARB_AGE_LIMIT``, ``HOST_QUANTUM``, ``HOST_CAP``, ``HOST_CREDITS``,
       ``HOST_PENDING`` and ``POOL_EXTENT``
   * - ``mch_regs_status``
     - What changes on its own: ``IRQ_STATUS`` and ``IRQ_ENABLE``, the
       ``REFRESH_LOST``, ``SCRUB_COUNT``, ``RH_EVENTS`` and ``ALERT_COUNT``
       counters, and the decode of the error-log registers whose state sits
       in ``mch_error_log``

A write takes effect at the end of its access phase. A read is muxed in two
steps, because the whole mux behind the upper address bits did not fit in the
1,000 ps input budget (it missed by 173 ps under the port loads). Every
register sits in one of seven blocks of 64 words:

.. list-table::
   :header-rows: 1

   * - Block
     - Offsets
     - Registers
     - Muxed in
   * - Scalar
     - ``0x000`` to ``0x0FC``
     - ``ID`` to ``RH_EVENTS``, ``FAILED_CHIP`` and ``SCRUB_COUNT``
     - all three modules
   * - Timing
     - ``0x100`` to ``0x1FC``
     - the timing registers
     - ``mch_regs``
   * - Map
     - ``0x200`` to ``0x2FC``
     - ``MAP_SEL``
     - ``mch_regs``
   * - Host
     - ``0x300`` to ``0x3FC``
     - ``HOST_QUANTUM``, ``HOST_CAP``, ``HOST_CREDITS``, ``HOST_PENDING``
     - ``mch_regs_host``
   * - Chip errors
     - ``0x400`` to ``0x4FC``
     - ``CHIP_ERRORS``
     - ``mch_regs_status``
   * - Pool
     - ``0x800`` to ``0x8FC``
     - ``POOL_EXTENT``
     - ``mch_regs_host``
   * - Init
     - ``0x1000`` to ``0x10FC``
     - the init table
     - ``mch_regs``

In the setup phase each block muxes its word by the low six bits of the word
address alone and loads it into its own 32-bit register. The submodules hand
their words to ``mch_regs`` together with a hit for the offsets they own, and
the three scalar words are ORed, because a module drives zero at an offset
that is not its own. Beside the words, ``mch_regs`` compares the block number
(``apb_paddr_i[15:8]``) and registers one select per block. A select is set
only for a mapped offset of its block and only for a read. In the access
phase ``apb_prdata_o`` is the OR of each word anded with its select, a few
gates behind flops. The selects have no reset, so that synthesis can take
flops strong enough to drive all 32 data bits, and they are cleared in the
first cycle out of reset instead, for an access phase that no setup phase
went before. ``apb_pslverr_o`` is registered in the setup phase when no
select is set.

For example, a read of ``0x0844`` loads extent 17 into the pool word and the
pool select, while the scalar word loads ``FAILED_CHIP[1]`` (offset ``0x044``
of its own block) and stays unselected. The data at the ports is the same as
with a single mux. Live values such as ``STATUS`` and the record registers
are taken at the end of the setup phase, unmapped offsets and writes read 0,
and ``apb_prdata_o`` keeps the last read's data between transfers.

The register a write goes to is decoded in the setup phase too. Every
writable register (each extent, init table word, timing register, host
register and so on) has a select flop, which loads the decode of the setup
phase's address, and in the access phase the write enable is that flop anded
with the write strobe. Decoded in the access phase, the 64 extent enables
hung off ``apb_paddr_i`` behind the SDC's input budget of 1,000 ps and missed
by 66.6 ps. The three modules hold 231 select flops in the default build.
APB holds the address from the setup phase through the access phase, so the
registered decode is the decode of the access phase's address. The checkers
of the three modules compare the writes and the register changes with that
address.

The selects load whenever the next cycle completes an access, which is the
setup phase. No setup phase falls while ``rst_n`` is low, because the APB
master is in the same reset, so the first setup phase is in the first cycle
out of reset, while ``PREADY`` is still low. Between transfers the selects
keep their value, which does no harm because a write needs the strobe of an
access phase. When an access phase is
directly followed by the next setup phase, the first transfer's write uses
its selects in its access phase, and the second transfer's selects load at
the end of its setup phase, a cycle later, so the two never mix.

The pulses to the error log (the record pop, the count clears and the map
write) are decoded from the setup phase as well and leave flops in the access
phase of their write, because a pulse decoded from the access phase would be a
path from the APB inputs straight to an output of the register file, which the
layout's port budgets leave no time for. APB holds the address, write and data
from the setup phase into the access phase, so the pulse still falls in the
cycle in which the write lands. The record registers (``RECORD_INFO``,
``RECORD_ADDR``, ``RECORD_SYNDROME``, ``RECORD_LINE_LO`` and
``RECORD_LINE_HI``) show the head of the record queue and read 0 while it is
empty.

Every source of ``IRQ_STATUS`` is a one-cycle pulse, except the PHY error,
which is a sticky level and sets its bit on the rising edge of any
subchannel's error. The status update is (status & ~clear) | event, so an
event in the cycle of a clearing write leaves its bit set.
``SUBCH_FAILED`` is set on the rising edge of a subchannel's failed flag.
``ROW_HAMMER`` is set by the pulse
that a subchannel's tracker sends for each row that becomes hot, and the same
pulse counts in that subchannel's field of ``RH_EVENTS``.

``FAILED_CHIP[S]`` is written by software and by the error log's mark. A
software write in the same cycle as a mark wins, and ``IRQ_STATUS.CHIP_FAILED``
is still set by the mark. A mark is written only while ``VALID`` is clear,
and it sets ``CHIP_FAILED`` unless a mark of the same subchannel was written
in the cycle before. For example, when software sets ``FAILED_CHIP[S]`` in the
cycle in which a count reaches the threshold, the mark that follows a cycle
later finds ``VALID`` set and is not written, but the interrupt is still
raised, as it would be for a mark that met the write in its own cycle.

Some values are delivered to the units differently from how they read back:

.. list-table::
   :header-rows: 1

   * - Register
     - Reads back
     - Delivered
   * - ``REFRESH_DEBT_LIMIT``
     - the written bits
     - 8 for 0 and for values above 8
   * - ``SCRUB_PERIOD``
     - the written bits
     - 1 for 0

The reset value of ``MAP_SEL`` depends on ``NUM_CHANNELS``. With one channel
the channel field selects 63 and every other field selects one address bit
lower than in the two-channel build, so the reset map is one-to-one in both.

Registers that come in arrays (timing, ``MAP_SEL``, per host and per
subchannel) are read through zero-padded views of the full index range that
the decode can produce, so a read never indexes past the end of an array in a
build with fewer hosts or subchannels.
