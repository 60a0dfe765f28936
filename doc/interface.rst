Interface Specification
=======================

Machala-MC is a two-channel DDR5-3200 memory controller for a pooled-memory
CXL device. Hosts reach it through one request port per channel. Each request
is checked against the pool table, decoded to a channel, subchannel, bank and
row, and queued in its subchannel. Each subchannel drives one 40-bit DDR5
subchannel (one rank of ten x4 chips) through a DFI-style 1:4 PHY interface
and protects every line with a Reed-Solomon code that corrects any one failed
chip. This document specifies what is seen at the ports and registers, fully
enough to build a reference model from.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``NUM_HOSTS``
     - 1 to 16
     - 16
     - Hosts served. Host IDs run from 0 to ``NUM_HOSTS`` - 1.
   * - ``NUM_CHANNELS``
     - 1 or 2
     - 2
     - Channels. There are ``NUM_CHANNELS`` ports and 2 x ``NUM_CHANNELS``
       subchannels.
   * - ``QUEUE_DEPTH``
     - 8 to 32
     - 32
     - Read entries and write entries per subchannel.
   * - ``RH_ENTRIES``
     - 4 to 16
     - 16
     - Rows tracked per bank by the row-hammer tracker.

Clock and reset
---------------

Everything runs on ``clk`` at 400 MHz, one quarter of the 1,600 MHz DRAM
clock. ``rst_n`` is asynchronous and active low, and its release must be
synchronous to ``clk``. There is one clock domain, so there is no partial
reset. Reset drops every queued request, credit and response, and forgets the
DRAM state, so software must run the init table again before traffic.

While ``rst_n`` is low no port accepts a transfer: no credit is returned, no
response is valid, and ``apb_pready_o`` is low. The setup phase of an APB
access may be in the first cycle after ``rst_n`` rises, so the earliest access
phase is in the second. No APB setup phase falls while ``rst_n`` is low. The
first credits are returned in the second cycle after ``rst_n`` rises.

Ports
-----

``P`` is the port index (0 to ``NUM_CHANNELS`` - 1) and ``S`` the subchannel
index (0 to 2 x ``NUM_CHANNELS`` - 1). Subchannels 2c and 2c + 1 belong to
channel c. Struct types are defined in ``mch_pkg``.

.. list-table:: Host request ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``host_mc_req_valid_i[P]``
     - in
     - 1
     - A request is presented. It is taken in that cycle (there is no ready).
   * - ``host_mc_req_i[P]``
     - in
     - ``mch_req_t``
     - ``host`` (4), ``tag`` (16), ``addr`` (34, line address, device byte
       address bits 39:6), ``opcode`` (2), ``poison`` (1).
   * - ``host_mc_req_data_i[P]``
     - in
     - 512
     - Write line, byte *b* in bits 8b+7:8b. Ignored for reads.
   * - ``host_mc_req_byte_en_i[P]``
     - in
     - 64
     - Byte enables of a partial write. Ignored for reads and full writes.
   * - ``mc_host_credit_o[P]``
     - out
     - ``NUM_HOSTS``
     - Bit *h* high for one cycle returns one credit for host *h* on port P.

.. list-table:: Response ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``mc_host_rsp_data_valid_o[P]``
     - out
     - 1
     - A read response is presented.
   * - ``mc_host_rsp_data_o[P]``
     - out
     - ``mch_rsp_t``
     - ``host``, ``tag``, ``status`` (OK or POISON).
   * - ``mc_host_rsp_data_line_o[P]``
     - out
     - 512
     - The line, same byte order as the request.
   * - ``host_mc_rsp_data_ready_i[P]``
     - in
     - 1
     - The link takes the response.
   * - ``mc_host_rsp_nodata_valid_o[P]``
     - out
     - 1
     - A write completion or an error response is presented.
   * - ``mc_host_rsp_nodata_o[P]``
     - out
     - ``mch_rsp_t``
     - ``host``, ``tag``, ``status`` (OK or ERROR).
   * - ``host_mc_rsp_nodata_ready_i[P]``
     - in
     - 1
     - The link takes the response.

.. list-table:: Register and interrupt ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1
     - APB (AMBA 3) control.
   * - ``apb_paddr_i``
     - in
     - 16
     - Byte address. Bits 1:0 are ignored.
   * - ``apb_pwdata_i``, ``apb_prdata_o``
     - in, out
     - 32
     - Write and read data.
   * - ``apb_pready_o``
     - out
     - 1
     - Low in reset and in the first cycle after ``rst_n`` rises, high from
       then on, so every access completes in its first access phase (no
       wait states).
   * - ``apb_pslverr_o``
     - out
     - 1
     - High in the access phase of an access to an unmapped address.
   * - ``mc_cpu_irq_o``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS`` and ``IRQ_ENABLE``.

.. list-table:: PHY ports, one set per subchannel
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``mc_phy_cmd_o[S]``
     - out
     - ``mch_dfi_slots_t``
     - Four command slots, slot *k* at DRAM clock 4c + *k* of cycle c.
   * - ``mc_phy_wrdata_o[S]``
     - out
     - 8 x 40
     - Write beats of the cycle.
   * - ``mc_phy_wrdata_en_o[S]``
     - out
     - 8
     - Bit *b* high when beat *b* carries write data.
   * - ``phy_mc_rddata_i[S]``
     - in
     - 8 x 40
     - Read beats of the cycle.
   * - ``phy_mc_rddata_valid_i[S]``
     - in
     - 8
     - Bit *b* high when beat *b* carries read data.
   * - ``phy_mc_alert_n_i[S]``
     - in
     - 1
     - Command-address parity alert from the RDIMM, active low.
   * - ``phy_mc_init_complete_i[S]``
     - in
     - 1
     - The PHY has finished its own training and the DIMM is powered up.

Requests
--------

Opcodes are ``OP_READ`` (0), ``OP_WRITE`` (1, full line) and
``OP_WRITE_PARTIAL`` (2, bytes whose enable is set). Opcode 3 is answered with
ERROR like a failed pool check. The ``poison`` bit of a write stores the line
as poisoned. It is ignored on a read.

Credits
~~~~~~~

Flow control is by credits per host and port. The link may send a request for
host *h* on port P only while it holds a credit for *h* on P, and each request
uses one. Each port has 32 request slots. ``HOST_CREDITS[h]`` sets how many
credits host *h* owns on each port, counting credits held by the link and
slots held by the host's requests. The controller returns at most one credit
per host and port per cycle, while the host owns fewer than
``HOST_CREDITS[h]`` and the port has a slot that is neither held nor promised.
A slot is freed when its request is granted into a subchannel or when its
error response is taken. After reset the credits are handed out one per cycle
per host. When fewer slots are free than hosts waiting for a credit, which
host gets the next one is free. Raising ``HOST_CREDITS[h]`` hands out more credits. Lowering it
withholds credits until the host owns fewer. The sum of ``HOST_CREDITS`` may
exceed 32, but a host then may have to wait for slots that others hold.

A host may have at most one outstanding request with a given tag. Requests of
one host keep their arrival order, cycle first and port index second, for each
line (see Ordering). The order between hosts is the grant order, which is free.

Pool check
~~~~~~~~~~

The pool table has 64 extents (``POOL_EXTENT``). An extent covers granules
``BASE`` to ``LIMIT`` inclusive, where a granule is 2^22 lines (256 MiB) and
the granule of a request is ``addr[33:22]``. A read passes when some valid
extent has its host and covers its granule, and a write passes when some such
covering extent is not read-only. A request from a host with no valid extent,
outside all of its extents, or writing where every covering extent is
read-only fails. So when two extents of one host overlap, the request passes
if any covering extent allows it (a write under a read-only and a writable
extent passes).

A failed request holds its slot, never reaches a queue or the DRAM, and is
answered with status ERROR on the no-data channel of the port it entered.
Its slot is freed when the response is taken.

A change to an extent applies to every request that is accepted in or after
the cycle of the APB write's access phase. Requests accepted earlier finish
normally.
``HOST_PENDING[h]`` counts host *h*'s requests from the cycle after their
acceptance on either port until they have entered a subchannel queue, through
the fourth cycle after the grant, or through the cycle after their ERROR
response is taken.
When an extent is removed from host A and its addresses are given to host B,
software must wait for ``HOST_PENDING[A]`` to read zero after removing the
extent and before it creates B's extent. Otherwise a write of A that was
checked earlier can be granted after B's writes and overwrite them.

Address map
~~~~~~~~~~~

Each DRAM address bit is taken from one bit of the line address, selected by
a 6-bit field of ``MAP_SEL``. Fields are numbered as in the table. A select of
34 or more reads as zero.

.. list-table::
   :header-rows: 1

   * - Field
     - DRAM bit
     - Reset select, two channels
     - Reset select, one channel
   * - 0
     - channel
     - 0
     - 63 (reads as zero)
   * - 1
     - subchannel
     - 1
     - 0
   * - 2 to 4
     - bank group bits 0 to 2
     - 2 to 4
     - 1 to 3
   * - 5 to 6
     - bank bits 0 to 1
     - 12 to 13
     - 11 to 12
   * - 7 to 22
     - row bits 0 to 15
     - 14 to 29
     - 13 to 28
   * - 23 to 29
     - column (burst index) bits 0 to 6
     - 5 to 11
     - 4 to 10

With one channel the channel field is ignored. The reset map is one-to-one on
the lines that the build can hold, in either build. It sends consecutive
lines to alternating channels (with two), then subchannels, then bank groups,
so a sequential stream keeps every bank group of every subchannel busy within
one row. Software may program any other map, which must be a one-to-one
function on the lines used.

Arbitration
~~~~~~~~~~~

Each channel grants at most one request per cycle. A request is eligible when
it is its host's oldest waiting request for its subchannel, its subchannel
queue of the right kind has room, and its host holds fewer entries of that
kind in that subchannel than ``HOST_CAP`` allows. Among eligible hosts the
grant follows deficit-weighted round robin with ``HOST_QUANTUM[h]`` lines per
round, run for each of the channel's four queues (read and write of each
subchannel) with the queues taking turns. With every host backlogged, each
host receives a share of the grants proportional to its quantum.

A request that has waited more than ``ARB_AGE_LIMIT`` cycles is aged and is
granted ahead of the round-robin order. Aged requests of different hosts or
subchannels are granted in round robin over the pairs of host and
subchannel, not oldest first, because the arbiter compares only the oldest
request of each pair.

One host and subchannel pair is never granted in two consecutive cycles, and
one queue is never granted by the round-robin order in two consecutive
cycles. A grant reaches the arbiter's counts one cycle late, and a subchannel
serves at most one line every two cycles anyway, so no bandwidth is lost.

A request accepted at its port in cycle *x* is aged from cycle
*x* + ``ARB_AGE_LIMIT`` + 4. If it is then the only waiting request of its
host for its subchannel, it is granted by cycle
*x* + ``ARB_AGE_LIMIT`` + 4 + 2 x ``NUM_HOSTS`` (*x* + 1,060 with the
defaults). With *k* older requests of its host for its subchannel still
waiting, add *k* (2 x ``NUM_HOSTS`` + 1). The bound holds while, up to the
grant, these conditions hold for the request and for each of the *k* older
ones, each for its own kind: its queue has at least three free entries, its
host holds at most ``HOST_CAP`` - 2 entries of that kind in that subchannel,
and for a write at least three of the port's 32 completion places are free
and no merge write-back blocks the subchannel's write buffer. For either
kind, no late scrub of the subchannel waits to be placed (see Patrol scrub).
An older request counts because the younger one waits behind it. The cap
in these conditions is the stored ``HOST_CAP`` field, which is never below 2
(see Registers), so a host that holds no entry of the kind always meets its
cap condition. A full queue holds the grant back, and the bound then counts
from the cycle in which the conditions hold again, with *k* taken in that
cycle. The bound assumes that ``ARB_AGE_LIMIT`` is not changed while the
requests wait. The granted request's slot is freed in the cycle after its
grant.

Responses
---------

A read is answered on the data channel of the port of its channel (port c for
channel c), whichever port it entered. Writes are completed with status OK on
the no-data channel of the port of their channel. Error responses leave on the
no-data channel of the port the request entered. Every accepted request gets
exactly one response. Responses leave in any order. Valid and payload hold
until ready.

A write is completed once it is in its subchannel's write queue. Every read
accepted after the completion was sent sees the write or a later one.

A read response has status OK with the stored line, or POISON when the line
was written poisoned, holds a chip error that cannot be corrected, or was
merged from such a line. The data of a POISON response is undefined. A line
never leaves with status OK unless it is the stored line.

Ordering
--------

For one host and one line, requests take effect in arrival order. Between
hosts, requests to one line take effect in grant order. The rules below give
the outcome where requests meet on one line.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Read after a write of the same line (any host, write granted first)
     - The read returns the write's data, merged with older data for a partial
       write, or POISON if the write was poisoned.
   * - Write after a write of the same line
     - The younger write's bytes win. A partial write keeps the bytes of the
       older writes that it does not enable.
   * - Write after a read of the same line
     - The read returns the data from before the write, also when a command
       parity alert makes the controller replay the read.
   * - Partial write to a poisoned line
     - The line stays poisoned.
   * - Full write to a poisoned line
     - The line is clean again.
   * - Read, partial write and patrol scrub of one line at once
     - The host requests behave as if the scrub were absent. A scrub never
       changes the data of a line except to correct it.
   * - Two requests of different hosts accepted in the same cycle
     - Order free.
   * - Register write while requests are queued
     - Pool extents, see Pool check. ``FAILED_CHIP`` applies to bursts whose
       first beat arrives after the write. Every other configuration register
       may be written only while ``STATUS.IDLE`` is set and no request is
       being sent, otherwise the outcome is undefined.

Inside a subchannel, the line's most recent host write whose DRAM write has not
yet retired from the replay window serves later reads of the line (forwarded
from the write buffer) and later partial writes (merged from it). Once that
write has retired, later requests of the line read the DRAM. A write is not
sent to the DRAM before every older read of its line has retired, so a read
replayed after a command parity alert still returns the older data. A patrol
scrub that finds a queued host write of its line is dropped and counts as
done, and a scrub cancelled by a host write never writes its line back.

To make the controller idle, software stops the link from sending requests,
waits until every request has been answered, and then waits for
``STATUS.IDLE``, which is set when no request is held in any slot or queue.

PHY interface
-------------

Commands
~~~~~~~~

Each cycle carries four slots. Slot *k* of cycle c is at DRAM clock 4c + *k*.
A slot holds one ``mch_dfi_cmd_t`` with ``cmd`` encoded as below, ``rank``
(always 0), ``bg``, ``bank``, ``row`` (ACT), ``col`` (burst index, RD and WR),
``mr_addr`` and ``mr_op`` (MRW). ACT, RD, WR and MRW are two-clock commands.
They start in slots 0 to 2 and the next slot is NOP.

.. list-table::
   :header-rows: 1

   * - Code
     - Command
     - Code
     - Command
   * - 0
     - NOP
     - 6
     - PREsb (bank index ``bank`` in every bank group)
   * - 1
     - ACT
     - 7
     - REFab
   * - 2
     - RD (BL16)
     - 8
     - REFsb (bank index ``bank`` in every bank group)
   * - 3
     - WR (BL16)
     - 9
     - RFMab
   * - 4
     - PRE (one bank)
     - 10
     - RFMsb
   * - 5
     - PREab
     - 11
     - MRW

Data beats
~~~~~~~~~~

A BL16 burst is 16 beats of 40 bits, two beats per DRAM clock. Beat *b* of a
cycle c on ``mc_phy_wrdata_o`` or ``phy_mc_rddata_i`` is at DRAM clock
4c + *b*/2 (rounded down), the even beat first. The beats of a WR at DRAM
clock D are at DRAM clocks D + ``T_CWL`` to D + ``T_CWL`` + 7, and the DIMM
returns the beats of a RD at DRAM clock D at DRAM clocks D + ``T_CL`` to
D + ``T_CL`` + 7. The enable and valid bits are set exactly for the beats of
a burst. Chip *i* (0 to 9) drives bits 4i+3:4i of every beat.

The code
~~~~~~~~

Each burst carries eight RS(10,8) codewords over GF(2^8). The code is the
galois instance ``galois.ReedSolomon(255, 253)`` shortened to eight message
symbols: the field is GF(2^8) with polynomial x^8 + x^4 + x^3 + x^2 + 1,
alpha = 2, the generator is (x - alpha)(x - alpha^2), and ``rs.encode`` of
eight symbols gives the codeword [m0, ..., m7, p0, p1]. Symbol *i* is the
coefficient of x^(9-i) and is carried by chip *i*, so chips 0 to 7 carry data
and chips 8 and 9 the check symbols.

Line byte *b* is data symbol *b* mod 8 of codeword *b* div 8. Codeword *k* is
on beats 2k and 2k + 1, the low nibble of each symbol on beat 2k and the high
nibble on beat 2k + 1.

On a read the controller corrects any error confined to one chip: a line is
returned with status OK when every codeword with a nonzero syndrome locates a
single error and all of them name the same chip. Otherwise the line is
uncorrectable and leaves with POISON. With a chip marked failed in
``FAILED_CHIP``, that chip is decoded as an erasure in every codeword and the
second syndrome checks the result, so any error in a second chip of a
codeword makes the line uncorrectable.

A poisoned line is written as a fixed pattern. Codeword *k* holds the symbols
of row *k* of the poison table on chips 0, 8 and 9, and zero on chips 1 to 7.
No pattern with all data symbols zero can work, because a check chip stuck at
zero would turn it into a single error on the other check chip. The rows were
chosen by an exhaustive search so that a poisoned line stays uncorrectable with
any one chip stuck at 0x00 or 0xFF, with or without a failed chip. A line whose
syndromes all equal those of the pattern is reported as poisoned, with or
without a failed chip, and leaves with POISON like any uncorrectable line.

.. list-table:: Poison table
   :header-rows: 1

   * - Codeword
     - Chip 0
     - Chip 8
     - Chip 9
   * - 0
     - 0x01
     - 0x01
     - 0x01
   * - 1
     - 0x02
     - 0x02
     - 0x11
   * - 2
     - 0x01
     - 0x01
     - 0x18
   * - 3
     - 0x02
     - 0x02
     - 0x23
   * - 4
     - 0x01
     - 0x01
     - 0x16
   * - 5
     - 0x02
     - 0x02
     - 0x3B
   * - 6
     - 0x01
     - 0x01
     - 0x08
   * - 7
     - 0x02
     - 0x02
     - 0x2C

Initialization
~~~~~~~~~~~~~~

After ``phy_mc_init_complete_i[S]`` is high and software writes
``CTRL.INIT_START``, subchannel S plays entries 0 to ``INIT_LENGTH`` - 1 of the
init table. Each entry's command goes out in slot 0 of one cycle with its
``bg``, ``bank``, ``mr_addr`` and ``mr_op``, and the next entry goes out
``WAIT`` + 1 cycles after it. The table's contents are firmware's. A replay
window after the last entry has waited, ``STATUS.INIT_DONE[S]`` is set and
traffic may flow. The section Command parity alerts gives that cycle and the
earliest start after a reset. Requests
accepted before then wait in their queues. A start written before init
complete is remembered. Once ``STATUS.INIT_DONE[S]`` is set, a further write
of ``CTRL.INIT_START`` has no effect on subchannel S until reset.

Timing
~~~~~~

Every timing parameter is a register in DRAM clocks (nCK). No command breaks
a programmed timing. Two commands of a cycle never share a bank. Read data is
returned by the DIMM model at ``T_CL`` and write data is expected at
``T_CWL``. ``T_CL`` must be at least 16 and ``T_CWL`` from 16 to 48.

.. list-table::
   :header-rows: 1

   * - Register
     - Minimum distance in nCK
   * - ``T_RCD``
     - ACT to RD or WR, same bank
   * - ``T_RP``
     - PRE, PREsb or PREab to ACT, REF or RFM of a bank it closed
   * - ``T_RAS``
     - ACT to PRE, same bank
   * - ``T_RC``
     - ACT to ACT, same bank
   * - ``T_RRD_S``, ``T_RRD_L``
     - ACT to ACT, different or same bank group
   * - ``T_FAW``
     - at most four ACTs in any window of ``T_FAW`` clocks
   * - ``T_CCD_S``
     - RD to RD or WR to WR, different bank group
   * - ``T_CCD_L``
     - RD to RD, same bank group
   * - ``T_CCD_L_WR``
     - WR to WR, same bank group
   * - ``T_WTR_S``, ``T_WTR_L``
     - WR to RD, different or same bank group: ``T_CWL`` + 8 + ``T_WTR_x``
   * - ``T_RTW``
     - RD to WR, any bank
   * - ``T_RTP``
     - RD to PRE, same bank
   * - ``T_WR``
     - WR to PRE, same bank: ``T_CWL`` + 8 + ``T_WR``
   * - ``T_MRD``
     - MRW to any other command
   * - ``T_MRW``
     - MRW to MRW
   * - ``T_RFC``
     - REFab or RFMab to any command
   * - ``T_RFCSB``
     - REFsb or RFMsb to ACT, REFsb or RFMsb of the same bank index
   * - ``T_REFSBRD``
     - REFsb or RFMsb to ACT of another bank index or to the next REFsb or
       RFMsb
   * - ``T_REFI``
     - average refresh interval, at least twice one refresh, see Refresh

A column command needs its bank open. ACT needs its bank closed. REFab and
RFMab need every bank closed, REFsb and RFMsb every bank of their index. The DIMM model checks each
rule and counts a breach as a failure.

Scheduling
----------

Each subchannel serves reads until its write queue holds ``HIGH`` writes, then
drains writes until it holds ``LOW``. It also turns to writes when a write is
ready and no read is, and back to reads when no write is ready. Among the
requests of the current mode, those whose bank is ready go first, and among
them the oldest.
A request that has waited ``SCHED_AGE_CAP`` cycles is aged. Aged requests go
ahead of every request that is not aged, in either mode: an aged read ends a
write drain and an aged write interrupts read mode. An aged read whose row is
not open yet gets its PRE and ACT in write mode, and write mode ends for an
aged read once the rows just opened for WRs have had one. Until then only WRs
to those rows are placed, so that a forced refresh does not find them unused,
and the read can wait one write-to-read turnaround after the last of them.
So every request is sent to the DRAM within ``SCHED_AGE_CAP`` cycles
plus the time needed to send the requests of its subchannel that were aged
before it, each a row miss at worst. The order of requests to different lines
is otherwise free.

A request whose ACT is held for row hammer (see Refresh management) waits in
addition for the RFM that releases it. The two sources of RFMs take turns,
hot rows are served oldest first and counts at the maximum first, so that RFM
comes after at most two refreshes forced by the debt and seven other RFMs
(three for older hot rows and four for counts). By the sum of each RFM's
lead (see Refresh management), bank closing, ``T_RFC`` and ``T_RFCSB``, this
adds at most about 1,050 cycles with RFMsb at the reset timing. The figure is
computed, not measured, it holds at the reset timing only, and it covers one
hold. A request that waits only because the hot table is full can be held
again when other rows become hot before its ACT is placed, so while the
traffic of other hosts keeps making rows hot, no bound is given for it.

Refresh
-------

With ``CTRL.REFRESH_EN`` set, every ``T_REFI`` DRAM clocks adds one refresh to
the debt of every subchannel. While a subchannel's queues hold requests its
refreshes are postponed, up to ``REFRESH_DEBT_LIMIT`` (1 to 8, a write of 0 or
more than 8 is taken as 8). While the queues are idle the debt is paid back
one refresh at a time, with the queues checked again before each. When the
debt reaches the limit, one refresh is forced ahead of all traffic. A refresh
is one REFab, or with ``CTRL.REFRESH_SAME_BANK`` set, four REFsb, one per bank
index. A round of REFsb that has started is finished before a change of
``CTRL.REFRESH_SAME_BANK`` takes effect, and the round counts as one refresh.
The current debt is in ``REFRESH_DEBT``.

The debt stays within the limit in normal operation, and a subchannel then
never goes more than (limit + 1) x ``T_REFI`` without a refresh. ``T_REFI``
must be at least twice the time of one refresh, ``T_RP`` + ``T_RFC`` for REFab
and 4 x (``T_RP`` + ``T_REFSBRD``) for a round of REFsb (996 nCK for REFab and
592 nCK for REFsb at the reset values). With less, refresh fills the DRAM's
time, and neither the debt bound nor the service of requests holds. When software
lowers the limit below the current debt, refreshes are forced one after
another until the debt is within the new limit. A tick that comes while a
forced refresh is still waiting is added all the same, so the debt can pass
the limit by one for a while. A tick that finds the debt at 8 cannot be added.
It is counted in ``REFRESH_LOST`` and sets ``IRQ_STATUS.REFRESH_LOST``.

A forced refresh does not wait for RD or WR, so the subchannel keeps rows
from being opened just before it. It predicts each tick from the interval
between the last two. Ticks fall on whole cycles, ``T_REFI`` DRAM clocks
apart on average, so a tick comes within a cycle of its prediction while
``T_REFI`` is unchanged. When the next tick will force a refresh (the debt
is at least the limit less one), no ACT goes to a bank of that refresh from
ceil(``T_RCD``/4) - 1 cycles before the predicted tick (6 cycles at the
reset ``T_RCD`` of 26 nCK). While a refresh is forced no ACT goes to a bank
that it or the rest of its round will refresh: every bank for REFab, and for
a round of REFsb every bank index from the next REFsb to index 3. RD and WR
to the banks of a forced refresh stop two cycles after the tick. So a row
opened before the hold can take its column command before the force, and
while refreshes are forced no row is opened and then closed by a forced
REFab or REFsb without a RD or WR to it. The exceptions are a column command
kept back by other traffic (the spacing of other RDs and WRs, a write drain
or full return slots), the ACTs of an alert recovery, a refresh forced by a
write of ``REFRESH_DEBT_LIMIT``, and the ticks up to the second after
``CTRL.REFRESH_EN`` is set or ``T_REFI`` is written.

Row-hammer tracking
-------------------

Each subchannel counts the ACTs of every bank in a space-saving table of
``RH_ENTRIES`` rows per bank. An entry holds a row, its estimated count and a
reference count. Every ACT of normal traffic that the subchannel drives to the
DRAM is counted, whether the scheduler placed it (for a host or a scrub) or an
alert recovery drove it again. The ACTs of the init table are not counted.
An ACT to a row that is in its bank's table adds one to the row's count. An ACT to a row
that is not in the table takes the entry with the smallest count, the
lowest-numbered one among equal counts, where an empty entry counts as 0. The
new row gets that count plus one as its count and that count as its
reference. For example, with four entries holding counts 5, 3, 7 and 3, a new
row replaces entry 1 and starts with count 4 and reference 3.

A row is hot when its count minus its reference reaches ``RH_LIMIT`` (a limit
of 0 acts as 1), that is, once it has had ``RH_LIMIT`` ACTs since it entered
the table or since its last RFM. A row is not hot merely because its count
passes the limit. With the count alone as the trigger, a host that cycles
through more rows than the table holds would raise every count to the limit
over time, and from then on every ACT in the bank would cost an RFM. Rows that
are evicted again and again are covered by the rolling activation count of
the bank.

When a row becomes hot, three things happen:

* the scheduler holds the ACTs that it would place to that row, so the
  other rows of the bank and the other hosts keep being served;
* the subchannel asks for an RFM of the row's bank, an RFMsb of its bank
  index, or an RFMab with ``RH_CTRL.RFM_ALL_BANK`` set, for the oldest hot row
  first;
* a record of kind 2 goes to the error log (see Error log),
  ``IRQ_STATUS.ROW_HAMMER`` is set and the row counts in ``RH_EVENTS``. The
  interrupt and the count do not depend on the record finding room.

The record of a hot row holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``KIND``
     - 2 (row hammer)
   * - ``SOURCE``
     - 2 (scrub) when a scrub's ACT made the row hot, 3 (command) for any
       other ACT
   * - Subchannel and DRAM address
     - The subchannel, and the bank group, bank and row of the hot row, with
       column 0
   * - ``CHIP`` and syndromes
     - 0
   * - ``HOST``
     - The host of the request whose ACT made the row hot, 0 for a scrub.
       For an ACT of an alert recovery, the host of the ACT that it repeats
       or of the ACT that had opened the row it reopens

Each RFM that the subchannel places releases every hot row of the banks that
it covers, whoever asked for it: an RFMab covers every bank, and an RFMsb of
bank index *b* covers bank *b* of every bank group. A released row is no
longer held, and its reference is set to its count, so the ACTs it had before
the RFM no longer count towards its limit. The count itself is never lowered.
So, between two clears, a row in the table has an estimated count at least as
high as the number of ACTs it has had, and a row that is not in the table has
had at most as many ACTs as the smallest count of its bank. Counts stop at
65,535. An ACT to a row whose count has stopped lowers its reference by one
instead (not below 0), so its count minus its reference still rises by one
per ACT and the limit keeps working, but the bound no longer holds for that
row.

A subchannel holds up to four hot rows at a time, each in a place of its
own. A row that becomes hot while no place is free waits in one further
place, and while a row waits there every ACT that the scheduler would place in
the subchannel is held. The row is held on its own as soon as a place is
free, and its record and interrupt come then. A place is free again from the
third cycle after the RFM that released its row at the soonest. Each release
takes the tracker for one cycle in which no ACT is driven, and the releases
of one RFM go one per such cycle, lowest place first. A row that becomes hot while the waiting place is
also taken is not marked. Its entry still shows it hot, so its next ACT
marks it.

An RFM also releases the rows of its banks that became hot through ACTs
driven before it but are not held yet: the waiting row, and a row whose ACT
was driven in one of the two cycles before the RFM was driven. Such a row still gets
its record, interrupt and count, but it is not held and asks for no RFM.

A placed ACT never reaches a row after the ACT that made the row hot, until
an RFM covering the row has been placed, provided that ``T_RC`` is at least
24 nCK. So between two clears, a row that keeps its table entry gets exactly
``RH_LIMIT`` ACTs from one RFM that releases it to the next, and as many from
entering the table to its first RFM. The exceptions are:

* ACTs that an alert recovery drives again are never held, and each one
  counts;
* a row that was not marked because every place and the waiting place were
  taken gets one more ACT each time this happens (every placed ACT is held
  while a row waits, so this takes ACTs already on their way to the DRAM or
  driven by a recovery);
* a clear forgets the ACTs that a row had before it, so a row can get up to
  ``RH_LIMIT`` - 1 ACTs before a clear and ``RH_LIMIT`` after it;
* a row that is evicted from the table starts again at a count minus
  reference of 1 when it comes back, so rows that evict each other are left
  to the rolling activation count of the bank.

Every ``RH_CLEAR_PERIOD`` refresh ticks (one per ``T_REFI``, counted only
while ``CTRL.REFRESH_EN`` is set) the tables of every bank are emptied. The
ticks are counted from reset, and from the last clear. A write of
``RH_CLEAR_PERIOD`` does not restart the count, so a period lowered to the
ticks already counted or below clears at the next tick. A period of 0 never
clears and holds the count at 0. ACTs driven in the cycle of the tick that
ends a period or earlier count in the old tables, later ones in the emptied
tables. Hot rows, the waiting one included, are not released by a clear and
stay held until their RFM. Setting the period to one refresh window (8,192
ticks) clears each bank once per retention period.

With ``RH_CTRL.ENABLE`` clear, ACTs are not counted and no row becomes hot.
Rows that were already hot stay held, keep asking for their RFM, and are
released by it as before, so a row that was hot when software cleared
``ENABLE`` is not held for good.

Refresh management
~~~~~~~~~~~~~~~~~~

With ``RH_CTRL.ENABLE`` set and ``STATUS.INIT_DONE[S]`` set, every bank of
subchannel S keeps a rolling activation count (RAA) from 0 to 1023. Every ACT
to the bank adds one, including the ACTs of an alert recovery and of a scrub,
and the count saturates at 1023. The ACTs of the init table come before
``STATUS.INIT_DONE[S]`` and are not counted. Refresh commands lower it, never
below 0:

.. list-table::
   :header-rows: 1

   * - Command
     - Banks
     - Lowered by
   * - REFab
     - every bank
     - ``RAA_REF_DECREMENT``
   * - REFsb
     - the bank of its index in every bank group
     - ``RAA_REF_DECREMENT``
   * - RFMab
     - every bank
     - ``RAA_THRESHOLDS.INITIAL``
   * - RFMsb
     - the bank of its index in every bank group
     - ``RAA_THRESHOLDS.INITIAL``

A REF or RFM that an alert recovery drives again lowers the counts only once.
An ACT and a refresh command of the same cycle are counted ACT first.

A bank whose count is at or above ``RAA_THRESHOLDS.INITIAL`` gets an RFM, and
so does the bank of every hot row. The RFM is an RFMsb of the bank's index,
or an RFMab when ``RH_CTRL.RFM_ALL_BANK`` is set. A bank whose count is at or
above ``RAA_THRESHOLDS.MAX`` has its ACTs held until a REF or RFM lowers the
count below it. Provided that ``T_RC`` is at least 24 nCK, these ACTs are
held in time, so a count passes ``MAX`` only through the ACTs of an alert
recovery, which are never held. For example,
with the reset values a bank asks for an RFM at its 32nd ACT since its count
was 0, and if the RFM has not been placed by its 96th ACT, the 97th waits.

Refresh and RFM share the command path in this order: a refresh forced by
the debt first, then RFMs, then the idle payback of the debt. A subchannel
asks for one RFM at a time. When both a hot row and a count want an RFM they
take turns, and among counts a bank at the maximum goes first, then the lowest
bank group and bank.

From the cycle after an RFM is chosen, no ACT goes to the banks it covers,
but their RD and WR go on. The RFM is asked for once no ACT has been driven
to those banks for a lead of ceil(``T_RCD``/4) + ceil(max(``T_RTW``,
``T_CWL`` + 8 + ``T_WTR_L``, ``T_CCD_L_WR``, ``T_CCD_L``)/4) + 2 cycles, 21 at
the reset timing, and no sooner than four cycles after the choice. So the
request whose own ACT called for the RFM gets its RD or WR first. From then on
the RFM closes its banks like a forced refresh: no ACT and no RD or WR goes to
them until it is placed, so a stream of row hits cannot hold it off. A row
opened before the RFM is closed by it without a RD or WR only when its command
is kept back for the whole lead by other traffic (the spacing of other RDs and
WRs, a write drain or full return slots) or by an alert recovery. This can
happen again at the row's next ACT until the request is aged, and for a read
while the return slots stay full.
The other banks keep their traffic. A refresh forced during the lead goes
first, and the banks of the RFM stay held meanwhile. An RFM does not
change the refresh debt, and it may go between two REFsb of a round that pays
back debt. After each REF or RFM the subchannel asks for no RFM for five
cycles. RFMab keeps every bank busy for ``T_RFC`` and RFMsb the banks of its
index for ``T_RFCSB``, see Timing.

Clearing ``RH_CTRL.ENABLE`` sets every rolling activation count to 0 and
leaves the row tables as they are. It ends the holds for counts at the
maximum. Rows that were hot still get their RFM. The row-hammer and RAA
registers must be changed only while the controller is idle or
``RH_CTRL.ENABLE`` is clear. ``RAA_THRESHOLDS.INITIAL`` must be at least 1
and ``MAX`` at least ``INITIAL``.

Patrol scrub
------------

With ``SCRUB_CTRL.ENABLE`` set and ``STATUS.INIT_DONE[S]`` set, subchannel S
reads one line of its DRAM every ``SCRUB_PERIOD`` cycles and corrects it in
place. The walk runs through the DRAM addresses of the subchannel with the
column fastest, then the bank group, then the bank, then the row, from row
``SCRUB_ROWS.FIRST`` to ``SCRUB_ROWS.LAST``, and then starts again at
``FIRST``. After reset it starts at column 0, bank group 0, bank 0 of row
``FIRST``, with ``FIRST`` as programmed when the first scrub starts. When
``SCRUB_ROWS`` is changed while the walk is in a row outside the new range,
the walk finishes that row and then goes on at ``FIRST``.
Clearing ``ENABLE`` stops the walk where it is, and setting it again goes on
from there.

A scrub falls due every ``SCRUB_PERIOD`` cycles while ``ENABLE`` and
``STATUS.INIT_DONE[S]`` are set. The period runs from one due point to the
next and not from the start of a scrub, so a scrub that starts late does not
delay the ones after it. A scrub starts when it falls due, or when the
previous scrub ends if that is later. Whether the first scrub after
``ENABLE`` is set falls due at once or one period later is free. At most two
scrubs are due at a time, the one in progress and one waiting, and a scrub
that would fall due beyond that is skipped. This happens only when the period
is shorter than a scrub takes. Clearing ``ENABLE`` drops a scrub that is due
but has not started, and a scrub in progress runs to its end. With the reset
values a subchannel's whole DRAM is covered.

``STATUS.SCRUB_BUSY[S]`` is set while the write entry reserved for scrubs
holds a line. It is set in the cycle after a line is placed in the entry and
cleared in the cycle after the entry is released. The entry is released when
the write-back WR has retired, when the scrub ends without a write-back, or
when a failed subchannel flushes it. A scrub ends without a write-back when
its line needs none and when a host write has cancelled it. A cancelled scrub
still reads its line, so its bit clears only once that RD has returned. A
write-back WR that is replayed after an alert keeps the bit set until it
retires. A scrub that is dropped at its placement never sets the bit.
``SCRUB_COUNT[S]`` has counted a scrub one cycle after its bit clears. A scrub
is not a request, and ``STATUS.IDLE`` does not wait for it. Before it changes
a register that may only be written while the controller is idle, software
must therefore also clear ``SCRUB_CTRL.ENABLE`` and then wait until
``STATUS.SCRUB_BUSY`` reads zero. A scrub can still be placed in the cycle
after the write that clears ``ENABLE``, so a ``STATUS`` read whose setup
phase falls in that cycle shows ``SCRUB_BUSY[S]`` set for every subchannel S
that has ``STATUS.INIT_DONE[S]`` set and has not failed.

A scrub reads its line through the decoder like a host read:

.. list-table::
   :header-rows: 1

   * - Line found
     - What the scrub does
   * - Clean, or stored poisoned by a host
     - Nothing is written and nothing is logged
   * - Corrected
     - The corrected line is written back with a WR, and a record is logged.
       A line whose only error is in the chip marked failed is written back
       too, but is not an event
   * - Uncorrectable
     - Nothing is written, and a record is logged

A scrub never changes the data that hosts see. A scrub that finds a queued
host write of its line is dropped. A host write that arrives before the
scrub's RD has issued cancels the scrub, and the scrub then writes nothing.
A host write that arrives later is ordered behind the scrub. Reads and
partial writes never match a scrub. Each scrub that ends, whether written
back, clean, dropped or cancelled, adds one to ``SCRUB_COUNT[S]``.

A scrub takes the write entry reserved for it, so it never takes an entry
from a host. Its RD and WR compete with host commands like any other write
entry, and refresh and RFM are never held back by them.

A placed scrub goes ahead of host requests as an aged request does (see
Scheduling), from its placement until it ends, and this holds for its RD,
its write-back WR and the ACT and PRE that they need. A scrub is placed in a
cycle in which no host request enters the subchannel's queues. Under host
load that is usually within a few cycles of its due point.

When two scrubs are due and neither has been placed, the older one is late.
While a late scrub waits, the channel's arbiter grants no host request to its
subchannel, read or write, and the scrub is placed at most four cycles after
the first cycle in which it is late. The four cycles come from the arbiter's
pipeline. The arbiter sees the late scrub one cycle after it becomes late and
picks nothing for the subchannel from then on, but up to three requests that
it picked earlier still enter the queues, one per cycle. The cycle after
them is free of host inserts, and the scrub takes it if it has not found a
free cycle before. ``STATUS.SCRUB_BUSY[S]`` is set one cycle after the
placement.

The hold on host requests lasts only while the late scrub is due, unplaced
and allowed to start. A loss of ``STATUS.INIT_DONE[S]`` or a failed
subchannel ends it in the same cycle. A write that clears
``SCRUB_CTRL.ENABLE`` with its access phase in cycle *t* ends it in cycle
*t* + 2, when the subchannel acts on the write (see Registers), and the
scrub can still be placed in *t* + 1. A late scrub whose hold has ended in
one of these ways does not start.

For example, at a period of 64 take scrubs that fall due in cycles 1,000 and
1,064, where a host request has entered the subchannel in every cycle since
1,000, so the first scrub is still unplaced. It is late from cycle 1,065. The
arbiter picks nothing for the subchannel from cycle 1,066, the requests it
picked in cycles 1,063 to 1,065 enter in cycles 1,066 to 1,068, and the scrub
is placed in cycle 1,069 at the latest.

Error log
---------

Every line that a subchannel reads from its DRAM for a host read, for the
old line of a partial write or for a scrub is an event when the decoder
corrected it or found it uncorrectable. Lines written poisoned by a host and
lines served from the write buffer are not events, but a line written
poisoned that a chip error has made uncorrectable is one. With a chip marked
failed in ``FAILED_CHIP[S]``, an error confined to that chip is not an event
and is not counted. Each row that becomes hot in a subchannel is a command
event (see Row-hammer tracking).

``CHIP_ERRORS[S][c]`` counts every corrected line of subchannel S that named
chip c. When a count reaches ``ERROR_THRESHOLD`` (not 0) while
``FAILED_CHIP[S].VALID`` is clear, the log writes that chip into
``FAILED_CHIP[S]`` with ``VALID`` set and sets ``IRQ_STATUS.CHIP_FAILED``. A
software write of ``FAILED_CHIP`` does not set that bit. An event reaches the
counters, ``FAILED_CHIP`` and the record queue within 100 cycles of the RD's
data.
As for a software write, the mark applies to bursts whose first beat arrives
after it, so reads already in flight decode in the mode that they started
with.

Each read event also goes into its subchannel's event FIFO of four entries,
and each command event into a second FIFO of the subchannel, of two entries.
An event that finds its FIFO full is dropped and counted in the
subchannel's field of ``EVENT_OVERFLOW``, whichever FIFO it was. The log takes
at most one event per cycle from the FIFOs of all subchannels, in round-robin
order, and stores it as a record in the record queue of 32 entries. The
order between a read event and a command event of one subchannel is free.
A record that finds the queue full is lost and counted in ``RECORD_STATUS``.
A ``RECORD_POP`` in the cycle in which a record arrives does not make room
for it. Each record that enters the queue sets
``IRQ_STATUS.RECORD``.

A record holds the kind, the source, the subchannel, the DRAM address, the
line address, the chip, the syndromes and the host:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``KIND``
     - 0 corrected, 1 uncorrectable, 2 row hammer, 3 replay failure, 4 PHY
       data error (see Lost read beats)
   * - ``SOURCE``
     - 0 host read, 1 old line of a partial write, 2 scrub, 3 command
   * - ``CHIP``
     - The chip that was corrected, 0 for an uncorrectable line or a command
       event
   * - ``HOST``
     - The host of the read or partial write, 0 for a scrub, and for a row
       hammer the host of the ACT that made the row hot
   * - Line address
     - The line that the address map sends to the record's DRAM address,
       found when the record enters the queue, with the ``MAP_SEL`` in force
       in that cycle. Line address bit *i* is the DRAM address bit whose
       field selects *i*, taken from the lowest such field, and 0 where no
       field selects *i*. The channel bit is *S* / 2 and the subchannel bit
       *S* mod 2 of the record's subchannel *S*. With one channel the
       channel field selects nothing
   * - Syndromes
     - S0 = c(alpha) and S1 = c(alpha^2) of the first codeword, in codeword
       order, whose syndromes are not both zero, with that codeword's index,
       where c(x) is the received codeword with symbol *i* the coefficient of
       x^(9-i). All zero for a command event

Software reads ``RECORD_INFO``, ``RECORD_ADDR``, ``RECORD_LINE_LO``,
``RECORD_LINE_HI`` and ``RECORD_SYNDROME`` and then writes ``RECORD_POP``.
When every line bit that the lines used can set is selected by some field,
the line address of a read, partial-write or scrub record is the line of
that access. A row-hammer record gives the line of its row at column 0. A
map that is changed while records wait in the queue does not change them.

Command parity alerts
---------------------

The RDIMM checks the parity of every command and
pulls ``phy_mc_alert_n_i[S]`` low when a command arrives damaged. The
subchannel then stops its traffic, brings the DRAM back to a known state, and
drives again, in their original order, every command that may have been lost.
Requests see only the delay. A subchannel that keeps failing is taken out of
service, and the other subchannels keep their full service throughout.

DIMM behaviour
~~~~~~~~~~~~~~

The testbench's DIMM model acts the RDIMM as below. DDR5 leaves the latency
and the pulse width to the part, so the values are the model's own. The
controller works with any pulse width of 3 to 255 cycles (12 to 1,020 nCK)
and with any latency that the replay window covers. The DIMM must hold the
alert low for at least 3 cycles, because the controller may still drive
commands in the two cycles after the alert goes low, and the DIMM has to drop
them too. With a one-cycle pulse such a command would run on a bank whose ACT
had been dropped. A pulse of 256 cycles or more is a stuck alert (see Retry
limit and failed subchannel).

.. list-table::
   :header-rows: 1

   * - Item
     - DIMM model
   * - Commands before the faulty one
     - Executed
   * - The faulty command, and every command whose first clock comes before
       ``phy_mc_alert_n_i`` is high again
     - Dropped. A dropped RD returns no beats, the beats of a dropped WR are
       ignored, and a dropped command changes no state
   * - Alert latency
     - ``phy_mc_alert_n_i`` goes low in the cycle that holds DRAM clock
       *D* + 40, where *D* is the first clock of the faulty command. A command
       driven in cycle c thus raises its alert in cycle c + 10
   * - Pulse width
     - Low for 16 cycles (64 nCK) unless the test sets another width of 3
       to 255 cycles
   * - A parity error on a command that is dropped anyway (driven after the
       faulty one and before ``phy_mc_alert_n_i`` is high again)
     - No effect of its own, no pulse of its own
   * - An alert with no faulty command, set by the test (a spurious or stuck
       alert)
     - Every command whose first clock comes while ``phy_mc_alert_n_i`` is
       low is dropped
   * - State after the alert
     - Banks open or closed as the executed commands left them, a refresh in
       progress runs to its end, and mode registers as the executed MRWs wrote
       them. The DIMM precharges nothing by itself
   * - Checks
     - Timing and bank state are checked on the executed commands

Replay window
~~~~~~~~~~~~~

Every command of normal traffic that a subchannel drives after
``STATUS.INIT_DONE``, ACT and PRE included, enters its replay window, and so
does the closing PREab of a recovery (step 6 below). The PREab and the ACTs of
steps 3 and 4 do not. A command falls due ``REPLAY_WINDOW`` cycles after it
was last driven, and it *retires* then or later, provided that no alert has
been seen since. Nothing retires from the cycle after ``phy_mc_alert_n_i`` is
first low until the recovery below has ended. Retirement is what makes a
command final:

* The line of a RD is used (for a response, a merge or a scrub decision) only
  after the RD has retired. Its read entry and return slot are released then.
  A RD that has fallen due also waits for its burst, see Lost read beats.
* A write entry is released only after its WR has retired.
* A WR is not driven before every older RD of its line has retired, see
  Ordering.

Commands retire in the order in which they were driven, at most four per
cycle and at most one column command (RD or WR) among them. A command that
would be the fifth retirement of a cycle, or its second column command,
retires in the next cycle, and every command behind it waits. Normal traffic
drives at most two commands per cycle and they fall due at the same spacing,
so the limits matter only for a backlog. Such a backlog builds up behind a
RD that waits for its burst, and during a recovery, after which every
command that fell due during it retires at that rate from the resume on. For example, if a RD, six ACTs
and PREs and a second RD are due in that order when the recovery resumes, the
first RD and three of the ACTs and PREs retire in the first cycle of the
resume, and the other three and the second RD in the second cycle.

A command that retires later than it fell due only holds its entry or slot
longer. If an alert comes before it has retired, it is replayed like any
unretired command, and the reopening ACTs start from the rows open when it was
last driven. That is safe, because retirement only releases the command's
entry, line or slot, and the replay drives it again in its original place.

``REPLAY_WINDOW`` must lie between *L* + 2 and 24, where *L* is the number of
cycles from the cycle in which a command is driven to the first cycle in which
its alert is low at the port. For the DIMM model *L* is 10, so the window must
be at least 12. A shorter window would let a dropped command retire before its
alert is seen, and its request would be answered from a read that never
happened. The upper limit keeps normal traffic within the window's 64
entries, which hold at most 48 commands when no alert comes.

After a recovery the window can hold more, so normal traffic stalls while the
window is nearly full. Let N(c) be the number of commands driven in cycle c
or before that have not retired by cycle c. A command of normal traffic is
driven in cycle c + 2 only if N(c) is 56 or less. For example, if N rises from
56 to 58 in cycle 200, commands may still go out in cycle 201 and none goes
out from cycle 202 until two cycles after N is back at 56. Banks stay open
through a stall and a refresh that falls due waits for its end. The stall
never applies to a recovery, whose PREab, reopening ACTs, replayed commands
and closing PREab are driven whatever N is. The window then never holds more
than 61 commands.

Recovery
~~~~~~~~

Let cycle A be the first cycle in which ``phy_mc_alert_n_i[S]`` is low. The
subchannel then goes through these steps:

#. Stop. The last command of normal traffic is driven in cycle A + 2 at the
   latest, and from then on the subchannel drives nothing until step 3.
   Requests are still accepted and queued.
#. Settle. The subchannel waits until ``phy_mc_alert_n_i`` is high, every RD
   driven so far has had its beats arrive or pass their time, and every
   distance that the Timing table requires from a command already driven to
   any later command has passed. After a beat error (see Lost read beats) it
   also waits until cycle E + ``REPLAY_WINDOW`` + 1 of the last one has
   passed. Settle sees ``phy_mc_alert_n_i`` of the cycle before, so the PREab
   of step 3 can fall in the first low cycle of a new alert, which the DIMM
   drops and which starts the recovery again.
#. Precharge. A PREab in slot 0.
#. Reopen. An ACT in slot 0 to every bank that was open when the oldest
   unretired command was last driven, to the row it had then, in order of
   bank group and then bank. With an empty window these are the banks left
   open by the last retired command. The first comes ``T_RP`` after the PREab
   and each next one the largest of ``T_RRD_S``, ``T_RRD_L`` and
   ``T_FAW``/4 after the one before, each rounded up to whole cycles.
#. Replay. Every unretired command, oldest first, each in the slot in which
   it was last driven and at the same number of cycles after its predecessor
   as when it was last driven. The first goes in the first cycle, two or
   more cycles after the last command of steps 3 and 4, in which the settle
   condition on timing holds again. A replayed WR sends its data
   ``T_CWL`` later as usual, and the line of a replayed RD replaces that of
   its earlier run.

   A timing write (see Registers) changes steps 4 and 5. Nothing is driven
   in its quiet cycles, and after them, for as long as the window holds a
   command driven before the write, each reopening ACT and each replayed
   cycle of commands waits until the settle condition on timing holds
   again, instead of keeping the spacing above. The recorded spacing may be
   shorter than the new distances.
#. Close. A PREab in slot 0 in the first cycle, two or more cycles after the
   last replayed command, in which the settle condition on timing holds
   again. It does not wait for the beats of a replayed RD, which can still
   arrive after it.
   This PREab enters the replay window like any command. When the last
   replayed command is itself the closing PREab of an earlier recovery, it
   serves as the close, and no further PREab is driven.
#. Resume. Normal traffic starts ``T_RP`` after the closing PREab, with every
   bank closed, and retirement resumes.

An alert that comes during steps 2 to 7 starts the recovery again at step 2,
and the replay then begins once more at the oldest unretired command, which
includes the commands already replayed and the closing PREab if it was driven.
Take the reset timing set, ``REPLAY_WINDOW`` at 16, a window whose
commands at cycle A were all last driven within the ``REPLAY_WINDOW`` cycles
before it, so that none has fallen due and still waits to retire, and no
timing write from the first of them to the resume. The
closing PREab is then driven at most 346 cycles after the first cycle in
which ``phy_mc_alert_n_i`` is high again, and normal traffic resumes at most
353 cycles after that cycle.

For example, a RD of line X is driven in cycle 100, an ACT to the bank of
line Y in cycle 101 and a RD of Y in cycle 108, and the DIMM finds a parity
error on the ACT. The RD of X runs, and the ACT and the RD of Y are dropped.
The alert is low from cycle 111 to 126. Nothing has retired since cycle 100,
so after the PREab and the reopening ACTs all three commands are driven again
with the same spacing. The first line of X is discarded, and the line of the
replayed RD is used.

Ordering across alerts
~~~~~~~~~~~~~~~~~~~~~~

A replayed read returns the data that it would have returned without the
alert, however many alerts come. A WR waits for the older RDs of its line to
retire, and a read of a line with a queued write is served from the write
buffer until that write's WR has retired, so the window never holds a RD and a
host's WR of the same line. A scrub's WR may meet a RD of its line there, but
it stores the data that the line already holds. Two WRs of one line may both
be in the window, and the replay keeps their order. Refresh debt, write
completions and responses count each request or refresh once, when it is
first placed or answered, and never again for a replay.

Lost read beats
~~~~~~~~~~~~~~~

Read data is matched to its RD by time alone. A burst that is missing in
part, or that comes one cycle late, would otherwise hand beats of one read to
the next, whose codewords are whole on each half and can decode clean. The
subchannel therefore treats a burst that breaks the timing of Data beats like
a parity alert.

A RD is *whole* once all 16 beats of its burst have arrived valid in the
cycles that Data beats gives. A RD retires only once it has fallen due and
is whole. Retirement is thus never the sign that a line is lost. With
``REPLAY_WINDOW`` at 12 and a read latency of 18 cycles, for example, every
RD falls due before its beats arrive and retires once it is whole. A RD that
is not whole has a missing beat, and it waits until it is driven again
(below).

A *beat error* is either of these, dated by its cycle E:

* A missing beat, which is a beat of a RD that is not valid in its expected
  cycle. E is the cycle that holds the last expected beat of its half burst
  (beats 0 to 7 or 8 to 15).
* An unexpected beat, which is a valid beat that no RD expects. E is the
  cycle after it.

A burst that slips by one cycle always leaves its first expected cycle with
a missing beat, so a slip is a beat error even when the next RD takes the
late beats. Each beat error after ``STATUS.INIT_DONE[S]`` is set and before
cycle F of a failure (see Retry limit and failed subchannel) has these
effects:

* A RD with a missing beat does not retire until it has been driven again,
  so no command driven after it retires either. After an unexpected beat
  nothing retires from cycle E + 1 until the PREab of step 3.
* Unless an alert is first low in cycle E + ``REPLAY_WINDOW`` + 1 or before,
  the beat error starts a recovery as an alert that is first low in that
  cycle would (see Recovery). During steps 3 to 7 that starts the recovery
  again at step 2. The delay lets the alert of a parity error arrive first,
  because the DIMM drops the RDs after a faulty command and their beats are
  missed before its alert can come.

Every unretired command is replayed, which includes every RD that is not
whole, so the data that it got is discarded and the line of its replay is
used. Host reads, the reads of partial writes and scrub reads are treated
alike. For example, a RD of host 3 and a RD of host 7 are driven in cycles
100 and 102 and the first burst comes one cycle late. The first RD misses
beats, host 7's RD may take the late beats but cannot retire behind the
first, and both are replayed with their own lines.

The recovery counts as a *PHY data error* when, at the end of step 2, a beat
error and no alert have come since the last PREab of step 3 (or since the
reset). An alert that comes in that time explains the lost beats. A PHY data
error has these effects:

* ``STATUS.PHY_ERROR[S]`` and ``IRQ_STATUS.PHY_ERROR`` are set.
* It counts toward ``REPLAY_RETRY_LIMIT`` as an alert does (see Retry limit
  and failed subchannel).
* The error log receives one command event of kind 4 (PHY data error) and
  source 3 (command), with chip 0, host 0 and syndromes 0. Its DRAM address is
  that of the RD of the first beat error since the last PREab of step 3, with
  the row that its bank had open when the RD was driven. For a missing beat
  that is the RD whose beat was missing. For an unexpected beat it is the
  oldest RD driven in cycle E or earlier whose burst had not arrived whole
  by then, and the address is 0 when there was none.

When the PHY data error reaches the retry limit, no PREab is driven and the
subchannel fails instead (see Retry limit and failed subchannel). The status
bit and the record come within 100 cycles of the end of step 2, and the
replay failure record of such a failure follows the PHY data error record.

A beat error before ``STATUS.INIT_DONE[S]`` starts no recovery and sets only
``STATUS.PHY_ERROR[S]`` and its interrupt. Beats in the 128 cycles after a
reset and beat errors from cycle F of a failed subchannel on are ignored.

Retry limit and failed subchannel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A subchannel fails when ``REPLAY_RETRY_LIMIT`` of its alerts and PHY data
errors (see Lost read beats) follow each other with no RD or WR of that
subchannel retiring between them. Other commands do
not count, because a subchannel whose closing PREab meets a parity error
every time retires only ACTs and PREabs and serves nothing. It also fails
when ``phy_mc_alert_n_i[S]`` stays low for 256 cycles in a row after
``STATUS.INIT_DONE[S]`` is set, because a stuck alert would otherwise hold
the recovery in step 2 for ever and its queued requests would hold every
host's caps and slots.

The failure is dated by the alert that decides it. For the retry limit, A is
the first low cycle of the last alert. For a stuck alert that first went low
in cycle A0, A is cycle A0 + 256, in which the controller sees the 256th low
cycle. As in step 1, commands may still be driven in cycles A + 1 and A + 2
and none after. The failure takes effect in cycle F, the first cycle at or
after A + 3 in which every RD driven before has had its beats arrive or pass
their time. When a PHY data error decides the failure, F is the cycle after
the end of step 2, in which the PREab of step 3 would have been driven.
Everything below starts in cycle F:

* The subchannel drives no command, refresh included, and its DRAM contents
  are lost.
* ``STATUS.SUBCH_FAILED[S]`` is set (``IRQ_STATUS.SUBCH_FAILED`` follows in
  cycle F + 1, as every interrupt bit follows its event), and the
  error log receives one record of kind 3 (replay failure) and source 3
  (command) with the bank group and bank of the oldest unretired command,
  row 0, column 0, chip 0 and host 0. Bank group and bank are 0 when that command names no
  single bank (PREab, REFab, RFMab, MRW) or the window is empty.
* No scrub of the subchannel starts, and a scrub in progress is dropped and
  counts in ``SCRUB_COUNT[S]``.
* Refresh ticks are not added to the subchannel's debt and are not counted in
  ``REFRESH_LOST``, and the subchannel asks for no refresh.
* Beat errors are ignored and set no ``STATUS.PHY_ERROR``. Every RD still
  without its line is answered POISON, as below, so no read waits for beats.

Every read queued in the subchannel at F is answered. A read whose line the
subchannel already holds (a forward from the write buffer that started before
F, or a RD that retired before cycle A + 1) leaves either with that line and
OK or with POISON. Every other one leaves with POISON, and that includes a
read that waits for the merge of a partial write. Writes queued at F were
completed with OK at their insert. Their data is lost, which is why no later
read of the subchannel returns a line.

A request that reaches the subchannel's queues from F on is not matched
against the writes queued there. A read is answered POISON without going to
the DRAM, also when it reads a line written before the failure. A write is
completed ERROR instead of OK on the no-data channel of the port of its
channel, and it has no effect. Every request accepted after
``STATUS.SUBCH_FAILED[S]`` reads set is answered that way. For a request
accepted between cycle A and that read, a write may be completed OK or
ERROR, and a read leaves with POISON unless it was forwarded from a queued
write.

The write entries of the subchannel are free within ``QUEUE_DEPTH`` + 16
cycles of F, and a write that arrives later within 16 cycles of its insert.

The reads of the subchannel leave on the data channel of port P of its
channel, which they share with the other subchannel of that channel. Their
bound is therefore counted in the cycles in which
``host_mc_rsp_data_ready_i[P]`` is high and the data channel does not hand
over a response of the other subchannel. Every read of the subchannel that
has not left by F leaves within ``QUEUE_DEPTH`` + 39 such cycles, counted from
cycle F, or from the cycle after its grant if that is later (71 cycles at the
default depth of 32). This holds for the reads queued at F and for reads that
keep arriving after it, also while the read queue stays full. The host caps,
credits and completion slots that requests to the subchannel hold are
returned this way, so they never hold a host back on the other subchannels.

The failed state is left only by a reset. ``STATUS.IDLE`` treats a failed
subchannel like any other.

Other effects
~~~~~~~~~~~~~

The other subchannels lose no throughput while one recovers or has failed,
and no subchannel loses a cycle of throughput when no alert comes. Requests to
a recovering subchannel wait in its queues and, once its queues or their host
caps are full, at the arbiter, in their hosts' own ingress slots.

Refresh ticks keep adding to the debt during a recovery, and a refresh that
falls due waits for the resume. A replayed REF or RFM does not lower the debt
a second time. The ACTs of steps 4 and 5 count in the activation counts of
their banks and rows like any ACT, because the DRAM opens those rows again.
A reopening ACT counts for the host whose ACT had opened the row, and a
replayed ACT for the host of its own request. A replayed ACT is never held
for a hot row.

A RD that is replayed reads its line again, and each reading that the decoder
corrects or finds uncorrectable is an error-log event, so a read replayed
after it ran may log twice. A line with a missing beat is never used and
logs nothing. Beat errors set ``STATUS.PHY_ERROR`` only as a PHY data error
(see Lost read beats), so the beats that a parity alert drops set nothing.

Initialization and reset
~~~~~~~~~~~~~~~~~~~~~~~~

``STATUS.INIT_DONE[S]`` is set in the first cycle that comes at least
``REPLAY_WINDOW`` cycles after the wait of the last init entry has ended (the
cycle in which a further entry would have gone out) and in which
``phy_mc_alert_n_i[S]`` was high in the cycle before. Every alert raised by an
init command therefore comes before it and has ended, so the DIMM drops no
command of normal traffic. An alert before ``STATUS.INIT_DONE[S]`` starts no
recovery and the init table is not replayed, but the alert counts in
``ALERT_COUNT``. Firmware reads ``ALERT_COUNT`` after init and, if it moved,
resets the controller and runs the table again.

A reset drops the replay window, a recovery in progress and the failed state,
along with everything else (see Clock and reset). A recovery that was cut
short leaves the DRAM in an unknown state, which the init table's PREab
clears. A command driven just before the reset may still be running in the
DRAM, a REFab for up to ``T_RFC``. The subchannel therefore starts its init
table no earlier than 128 cycles after ``rst_n`` rises, and only while
``phy_mc_alert_n_i[S]`` is high. The 128 cycles cover the longest wait after
any command at the reset timing set, which is 119 cycles for a REFab. For a
DRAM whose own tRFC is longer than the reset ``T_RFC``, firmware begins the
init table with a NOP entry whose ``WAIT`` is at least tRFC/4 - 128 cycles.

Read beats that arrive in the 128 cycles after ``rst_n`` rises belong to RDs
driven before the reset. They are ignored and set no ``STATUS.PHY_ERROR``.

Registers
---------

All registers are 32 bits wide. A read returns the register's value in the
cycle of its setup phase. Fields not listed read as zero and ignore
writes. Writes to read-only registers are ignored. An access to an address
not in the table is answered with ``apb_pslverr_o``, reads zero and changes
nothing. The software header ``sw/mch_regs.h`` gives the same map.

A write lands in its register at the end of its access phase. The subchannels
take their configuration, except ``FAILED_CHIP``, ``CTRL.INIT_START`` and the
init table, one cycle later than the rest of the controller, so a write whose
access phase is in cycle *t* acts in the subchannels from cycle *t* + 2. This
shows for the registers that may be written while requests are served:
``SCRUB_CTRL``, ``SCRUB_PERIOD``, ``SCRUB_ROWS``, ``CTRL.REFRESH_EN``,
``CTRL.REFRESH_SAME_BANK`` and ``REFRESH_DEBT_LIMIT``. For example, after
``SCRUB_CTRL.ENABLE`` is cleared in cycle *t*, a due scrub can still be
placed in *t* + 1, and after ``CTRL.REFRESH_EN`` is cleared, a refresh tick
in *t* + 1 is still added to the debt or counted in ``REFRESH_LOST``.
From *t* + 2 every command keeps the new distance from every earlier command,
also from one driven before the write.

To keep that rule, once ``STATUS.INIT_DONE[S]`` is set, a write to a timing
register that sets a distance (offsets 0x0104 to 0x0154, every one but
``T_CL`` and ``T_REFI``) makes subchannel S drive no command in DFI cycles
*t* + 2 to *t* + 6 + ceil((*D* - 1)/4). Here *D* is the largest minimum
distance of the Timing table under the new values, with ``T_CWL`` + 8 added
to ``T_WR``, ``T_WTR_S`` and ``T_WTR_L`` as the table gives them. A write of
an unchanged value counts too. At the reset values *D* is ``T_RFC`` (472 nCK),
so the subchannels are quiet up to *t* + 124, and with every register at
1,023 and ``T_CWL`` at 48, *D* is 1,079 nCK and the quiet cycles end in
*t* + 276. Refreshes, RFMs, scrubs and requests that fall due meanwhile
wait, and a forced refresh is placed after the quiet cycles. A further
timing write in that time starts the count again from its own *t*, so
software that keeps writing timing registers holds refresh off. The init
table keeps its own spacing, which firmware sets.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields and reset value
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D430001
   * - 0x0004
     - ``CTRL``
     - RW
     - bit 0 ``INIT_START`` (write 1 starts init in every subchannel, reads
       0), bit 1 ``REFRESH_EN`` (0), bit 2 ``REFRESH_SAME_BANK`` (0)
   * - 0x0008
     - ``STATUS``
     - RO
     - bits 3:0 ``INIT_DONE`` per subchannel, bit 8 ``IDLE``, bits 15:12
       ``PHY_ERROR`` per subchannel (sticky until reset), bits 19:16
       ``SUBCH_FAILED`` per subchannel (sticky until reset, see Command
       parity alerts), bits 23:20 ``SCRUB_BUSY`` per subchannel (see Patrol
       scrub)
   * - 0x000C
     - ``IRQ_STATUS``
     - W1C
     - One bit per source, each set in the cycle after its event and
       cleared by writing 1 (0): bit 0 ``PHY_ERROR`` (a subchannel's ``STATUS.PHY_ERROR``
       becomes set), bit 1 ``RECORD`` (a record enters the record queue),
       bit 2 ``CHIP_FAILED`` (the error log marks a chip failed), bit 3
       ``SUBCH_FAILED`` (a subchannel's ``STATUS.SUBCH_FAILED`` becomes set), bit 4
       ``ROW_HAMMER`` (a row becomes hot in any subchannel), bit 5
       ``REFRESH_LOST`` (a refresh tick could not be added to a debt). An
       event in the cycle of the clearing write leaves its bit set
   * - 0x0010
     - ``IRQ_ENABLE``
     - RW
     - bits 5:0, one per ``IRQ_STATUS`` bit (0). ``mc_cpu_irq_o`` is high
       while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``
   * - 0x0014
     - ``INIT_LENGTH``
     - RW
     - bits 5:0, entries to play, 0 to 32, larger values are not allowed (0)
   * - 0x0018
     - ``REPLAY_WINDOW``
     - RW
     - bits 7:0, cycles a command stays replayable, 12 to 24, see Command
       parity alerts (16)
   * - 0x001C
     - ``REFRESH_DEBT_LIMIT``
     - RW
     - bits 3:0 (8)
   * - 0x0020
     - ``WRITE_WATERMARK``
     - RW
     - bits 5:0 ``HIGH`` (3/4 of ``QUEUE_DEPTH``), bits 13:8 ``LOW`` (1/4 of
       ``QUEUE_DEPTH``), in write entries. ``LOW`` must be below ``HIGH``,
       and ``HIGH`` at most ``QUEUE_DEPTH`` - 1
   * - 0x0024
     - ``SCHED_AGE_CAP``
     - RW
     - bits 15:0, cycles (160)
   * - 0x0028
     - ``ARB_AGE_LIMIT``
     - RW
     - bits 15:0, cycles (1024)
   * - 0x002C
     - ``REFRESH_DEBT``
     - RO
     - 4 bits per subchannel, subchannel S in bits 4S+3:4S
   * - 0x0030
     - ``REFRESH_LOST``
     - RO
     - 8 bits per subchannel, subchannel S in bits 8S+7:8S, refresh ticks
       that could not be added to the debt, saturating at 255 (0)
   * - 0x0040 + 4S
     - ``FAILED_CHIP[S]``
     - RW
     - bits 3:0 ``CHIP`` (0 to 9, larger values are not allowed), bit 4
       ``VALID`` (0). The error log also sets it, see Error log
   * - 0x0060
     - ``RECORD_STATUS``
     - RO
     - bits 5:0 records in the queue (0 to 32), bits 31:16 records lost
       while the queue was full, saturating (0)
   * - 0x0064
     - ``RECORD_INFO``
     - RO
     - The oldest record: bits 2:0 ``KIND``, bits 5:4 ``SOURCE``, bits 9:8
       subchannel, bits 15:12 ``CHIP``, bits 19:16 ``HOST``, bits 26:24
       codeword of the syndrome, bit 31 ``VALID`` (the queue is not empty).
       Reads 0 when the queue is empty
   * - 0x0068
     - ``RECORD_ADDR``
     - RO
     - The oldest record's DRAM address: bits 6:0 column, bits 22:7 row,
       bits 24:23 bank, bits 27:25 bank group
   * - 0x006C
     - ``RECORD_SYNDROME``
     - RO
     - The oldest record's syndromes: bits 7:0 S0, bits 15:8 S1
   * - 0x0070
     - ``RECORD_POP``
     - WO
     - Writing 1 to bit 0 removes the oldest record. Reads 0
   * - 0x0074
     - ``EVENT_OVERFLOW``
     - RO
     - 8 bits per subchannel, subchannel S in bits 8S+7:8S, events dropped
       because one of the subchannel's event FIFOs was full, saturating (0)
   * - 0x0078
     - ``ERROR_THRESHOLD``
     - RW
     - bits 15:0, corrected errors of one chip that mark it failed, 0
       turns hardware marking off (16)
   * - 0x007C
     - ``RECORD_LINE_LO``
     - RO
     - The oldest record's line address, bits 31:0 (see Error log). Reads 0
       when the queue is empty
   * - 0x0080
     - ``SCRUB_CTRL``
     - RW
     - bit 0 ``ENABLE`` (0)
   * - 0x0084
     - ``SCRUB_PERIOD``
     - RW
     - bits 23:0, cycles from one scrub of a subchannel to its next, 0 is
       taken as 1 (128)
   * - 0x0088
     - ``SCRUB_ROWS``
     - RW
     - bits 15:0 ``FIRST`` (0), bits 31:16 ``LAST`` (0xFFFF), the rows
       that the walk covers. ``FIRST`` must not exceed ``LAST``
   * - 0x0090 + 4S
     - ``SCRUB_COUNT[S]``
     - RO
     - bits 31:0, scrubs of subchannel S that completed, wrapping (0)
   * - 0x00A0
     - ``RECORD_LINE_HI``
     - RO
     - bits 1:0, the oldest record's line address bits 33:32. Reads 0 when
       the queue is empty
   * - 0x00C0
     - ``REPLAY_RETRY_LIMIT``
     - RW
     - bits 3:0, alerts in a row with no RD or WR retiring after which a
       subchannel fails, 0 is taken as 1 (4)
   * - 0x00C4
     - ``ALERT_COUNT``
     - RO
     - 8 bits per subchannel, subchannel S in bits 8S+7:8S, cycles in which
       ``phy_mc_alert_n_i[S]`` is low after being high or in reset the cycle
       before, saturating at 255 (0)
   * - 0x00C8
     - ``READ_MARGIN``
     - RW
     - bits 7:0, read and written with no effect on the controller, kept
       for firmware that writes it (4)
   * - 0x00D0
     - ``RH_CTRL``
     - RW
     - bit 0 ``ENABLE`` (0), row-hammer tracking and rolling activation
       counts, bit 1 ``RFM_ALL_BANK`` (0), RFMab instead of RFMsb
   * - 0x00D4
     - ``RH_LIMIT``
     - RW
     - bits 15:0, activations since a row's reference count that make it
       hot, 0 acts as 1 (512)
   * - 0x00D8
     - ``RH_CLEAR_PERIOD``
     - RW
     - bits 15:0, refresh ticks from one clear of the row-hammer tables to
       the next, 0 never clears (8192)
   * - 0x00DC
     - ``RAA_THRESHOLDS``
     - RW
     - bits 9:0 ``INITIAL`` (32), bits 25:16 ``MAX`` (96), see Refresh
       management
   * - 0x00E0
     - ``RAA_REF_DECREMENT``
     - RW
     - bits 9:0, lowering of the counts by each REF (16)
   * - 0x00E4
     - ``RH_EVENTS``
     - RO
     - 8 bits per subchannel, subchannel S in bits 8S+7:8S, rows that became
       hot, saturating at 255, counted whether or not the record finds room
       in the error log (0)
   * - 0x0400 + 64S + 4c
     - ``CHIP_ERRORS[S][c]``
     - RW
     - bits 15:0, corrected errors that named chip c (0 to 9) of subchannel
       S, saturating. A write of any value clears it (0)
   * - 0x0100 + 4i
     - timing
     - RW
     - bits 9:0 (bits 15:0 for ``T_REFI``, whose least value Refresh gives),
       in the order and with the reset values of the timing table below
   * - 0x0200 + 4i
     - ``MAP_SEL[i]``, i = 0 to 7
     - RW
     - field 4i + j in bits 8j+5:8j, reset as in Address map
   * - 0x0300 + 4h
     - ``HOST_QUANTUM[h]``
     - RW
     - bits 7:0, lines per round (4)
   * - 0x0340 + 4h
     - ``HOST_CAP[h]``
     - RW
     - bits 5:0 ``READ`` (8), bits 13:8 ``WRITE`` (8), entries per
       subchannel. A field written 0 or 1 stores 2, the smallest cap under
       which the age bound of Arbitration holds
   * - 0x0380 + 4h
     - ``HOST_CREDITS[h]``
     - RW
     - bits 5:0, credits per port (32 / ``NUM_HOSTS``, rounded down)
   * - 0x03C0 + 4h
     - ``HOST_PENDING[h]``
     - RO
     - bits 6:0, requests accepted and not yet queued or answered with ERROR
   * - 0x0800 + 4e
     - ``POOL_EXTENT[e]``, e = 0 to 63
     - RW
     - bits 11:0 ``BASE``, bits 23:12 ``LIMIT``, bits 27:24 ``HOST``, bit 30
       ``READ_ONLY``, bit 31 ``VALID`` (0)
   * - 0x1000 + 8i
     - ``INIT_CMD[i]``, i = 0 to 31
     - RW
     - bits 3:0 ``CMD``, bits 6:4 ``BG``, bits 9:8 ``BANK``, bits 23:16
       ``MR_ADDR``, bits 31:24 ``MR_OP`` (0)
   * - 0x1004 + 8i
     - ``INIT_WAIT[i]``
     - RW
     - bits 15:0, cycles after the entry (0)

Registers of subchannels, hosts or ports that the build does not have are
unmapped. The timing registers, from offset 0x0100 in steps of 4, with their
reset values in nCK (the test plan's timing set, DDR5-3200AN with 16 Gb x4
parts):

.. list-table::
   :header-rows: 1

   * - i
     - Name
     - Reset
     - i
     - Name
     - Reset
   * - 0
     - ``T_CL``
     - 26
     - 12
     - ``T_WTR_S``
     - 4
   * - 1
     - ``T_CWL``
     - 24
     - 13
     - ``T_WTR_L``
     - 16
   * - 2
     - ``T_RCD``
     - 26
     - 14
     - ``T_RTW``
     - 12
   * - 3
     - ``T_RP``
     - 26
     - 15
     - ``T_RTP``
     - 12
   * - 4
     - ``T_RAS``
     - 52
     - 16
     - ``T_WR``
     - 48
   * - 5
     - ``T_RC``
     - 78
     - 17
     - ``T_MRD``
     - 23
   * - 6
     - ``T_RRD_S``
     - 8
     - 18
     - ``T_MRW``
     - 8
   * - 7
     - ``T_RRD_L``
     - 8
     - 19
     - ``T_RFC``
     - 472
   * - 8
     - ``T_FAW``
     - 32
     - 20
     - ``T_RFCSB``
     - 208
   * - 9
     - ``T_CCD_S``
     - 8
     - 21
     - ``T_REFSBRD``
     - 48
   * - 10
     - ``T_CCD_L``
     - 8
     - 22
     - ``T_REFI``
     - 6240
   * - 11
     - ``T_CCD_L_WR``
     - 32
     -
     -
     -

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - What the requester sees
   * - Host without a valid extent, address outside its extents, write to a
       read-only extent, opcode 3
     - ERROR on the no-data channel of the entry port
   * - Line with a chip error that cannot be corrected, or written poisoned
     - POISON on the data channel
   * - Unmapped APB address
     - ``apb_pslverr_o``
   * - Read beat missing or unexpected at the PHY, with no alert to explain
       it (see Lost read beats)
     - The read is replayed, ``STATUS.PHY_ERROR`` and
       ``IRQ_STATUS.PHY_ERROR`` are set, and a record of kind 4 is logged

Deviations
----------

Every part specified here is in the RTL. Where the RTL still differs from
this specification, the README lists the difference with the known issues.
