==========================
hw_lrc Local Repair Cache
==========================

1. Design
=========

hw_lrc keeps the repairs of its cluster and loads them into the SRAM
wrappers over the cluster's repair chain. It holds 32 entries, fills them
with the fuse records that the allocator sends at boot, turns the analysis
results of the BIRA into spare requests to the allocator and enters every
granted spare. With the soft-repair enable set, a result is entered and loaded
into the chain before its requests are sent. The behaviour seen at its ports is specified
in the Interface Specification, section 8.7, and in the Mailbox Protocol.
This document gives the internal design and the cycle timing.

Every answer from the allocator is taken from the RSP stream in the cycle it
arrives. The mailbox keeps one request outstanding, so it needs a single
request register, a retry timer and the index of the entry it reserved.
Reports to the controller pass a three-entry queue and leave it only with
the controller's report credit. No chain load starts while the MBIST drives
the SRAM test bus. The chain loader builds
the 40-bit word of each SRAM in a three-stage compare pipeline while the
previous word shifts out, so the chain takes one bit in every cycle of a
load.

The unit is split into the modules listed below.

====================  ==============================================================
Module                Contents
====================  ==============================================================
``hw_lrc``            Submodule wiring
``hw_lrc_table``      32 entries, lowest free entry, spare lookup for the BIRA,
                      count of entries in use
``hw_lrc_mailbox``    RSP decode, boot load, result intake, request order, request
                      register, retry timer, sticky status and counts
``hw_lrc_chain``      Load control, word build pipeline, shift register, chain
                      counts and the outcome of ``RELOAD``
``hw_lrc_regs``       Command buffer, ``COMPL`` and report queue, message register,
                      retry settings, register window
``hw_lrc_pkg``        Entry, status and state types
====================  ==============================================================

2. Ports
========

The ports of hw_lrc are listed below. All are synchronous to ``clk_i``. The
parameter ``Srams`` is the number of SRAMs on the repair chain (16 in the
small build, 64 in the large one).

====================  ====  ======================  ==================================================
Port                  Dir   Type                    Description
====================  ====  ======================  ==================================================
``clk_i``             in    logic                   Fabric clock
``rst_ni``            in    logic                   Reset, asynchronous assert
``x_i``, ``y_i``      in    logic [1:0]             Router coordinates, source of ``SPARE_REQ``
``cluster_i``         in    logic [3:0]             Cluster field of ``SPARE_REQ``
``cmd_valid_i``       in    logic                   ``LRC_CMD`` from the NI
``cmd_ready_o``       out   logic                   Command buffer free
``cmd_i``             in    ``cmd_t``               Command
``msg_valid_o``       out   logic                   ``COMPL`` or ``LRC_REPORT`` to the controller
``msg_ready_i``       in    logic                   Message taken
``msg_o``             out   ``msg_t``               Message, from flops
``reg_req_i``         in    ``reg_req_t``           Cluster register bus, unit 3 on ``addr[11:8]``
``reg_rsp_o``         out   ``reg_rsp_t``           Answer in the cycle after the request
``rsp_valid_i``       in    logic                   RSP stream from the NI
``rsp_ready_o``       out   logic                   RSP flit taken
``rsp_flit_i``        in    ``pkt_flit_t``          RSP flit
``req_valid_o``       out   logic                   REQ stream to the NI
``req_ready_i``       in    logic                   REQ flit taken
``req_flit_o``        out   ``pkt_flit_t``          ``SPARE_REQ``, one head-tail flit, from flops
``pwr_ok_i``          in    logic                   Synchronized cluster power good
``bira_sram_i``       in    logic [5:0]             SRAM that the BIRA analyses
``spare_used_o``      out   logic [3:0]             Spares of ``bira_sram_i`` in entries not free
``result_valid_i``    in    logic                   Analysis result offered
``result_ready_o``    out   logic                   Result taken
``result_i``          in    ``bira_result_t``       Result
``lrc_busy_o``        out   logic                   Boot not finished, or spares of a result pending
``bira_discard_i``    in    logic                   Analysis discarded, counted
``bira_busy_i``       in    logic                   BIRA analysing or holding a result
``repair_req_o``      out   ``repair_req_t``        Repair chain shift, data and update
``repair_data_i``     in    logic                   Repair chain return
``chain_loaded_o``    out   logic                   Last load completed, none pending, power good
``repair_ready_o``    out   logic                   MBIST run may start or end, not registered
``mbist_run_i``       in    logic                   MBIST run drives the test bus, loads wait
``report_credit_i``   in    logic                   One-cycle pulse, the controller took a report
====================  ====  ======================  ==================================================

``cmd_ready_o`` and ``rsp_ready_o`` are low in reset and in the first cycle
after it. ``spare_used_o`` follows ``bira_sram_i`` in the same cycle, with
rows 0 and 1 in bits [1:0] and columns 0 and 1 in bits [3:2]. The repair
chain outputs are forced to zero while ``pwr_ok_i`` is low, and hw_tile
gates them again at the pins.

3. Entry table
==============

Each entry holds a repair (``repair_t``) and one of the states listed below.
Entries are flops and are reset to free with a zero repair.

==================  ====  ===========================================================
State               Code  Meaning
==================  ====  ===========================================================
free                0     Unused, reads as zero
reserved            1     Set aside for the outstanding request, not applied
granted             2     Granted since the last reset
fuse                3     Loaded from a ``BOOT_RECORD``
soft queued         4     Soft entry, request not yet sent
soft requested      5     Soft entry, request outstanding
soft refused        6     Soft entry that the allocator refused
==================  ====  ===========================================================

A boot record, a reserved entry and a soft entry all take the lowest free
entry, found by a 32-bit priority encoder in the cycle of the write. Only
reserved, soft queued and soft requested entries ever change again. A grant
makes a reserved or soft requested entry granted. A refusal frees a reserved
entry and clears its repair, and makes a soft requested entry soft refused.
Granted, fuse and soft refused entries stay until reset. A counter of the
entries in use feeds ``LRC_STATUS[21:16]``. The applied states are those
above reserved, so the chain tests bits 2 and 1 of the state.

The spare lookup compares the SRAM field of every entry that is not free
with ``bira_sram_i`` and sets the bit of the entry's kind and spare. Reserved
and soft entries count, so the BIRA never picks a spare that a request in
flight may still be granted, nor one that a soft entry holds.

4. Mailbox side
===============

4.1 Boot load
-------------

Each single-flit ``BOOT_RECORD`` that arrives before the boot is finished
fills the lowest free entry as fuse and is counted. ``BOOT_END`` stores its
count. The boot is finished in the cycle in which both the marker and that
number of records have arrived, in either order, and that cycle requests a
chain load. A marker whose count is below the records already counted
finishes the boot at once with the boot-mismatch bit and a BOOT_COUNT report.

An RSP flit is dropped with the protocol-error bit when it is a head without
a tail, has a type other than the four mailbox answers and boot messages, is
a boot message after the boot, is a second ``BOOT_END``, or is a record that
finds no free entry. Body and tail flits of a split packet are dropped
without a further flag. Fields that the LRC does not use (destination,
source, the repair of an answer, the record index, the cluster) are not
checked.

4.2 Requests
------------

A result is taken while the boot is finished, no spare of an earlier result
is left to enter or to request, no request for a reserved entry is
outstanding, the report queue has room for two reports (section 4.6), and
no answer is accepted and no timer expires in that cycle. ``LRC_LAST`` is written and the
soft-repair enable is sampled. An unrepairable result queues no spare and
reports UNREPAIRABLE at once.

With the enable clear, the chosen spares become a four-bit pending mask in
the order row 0, row 1, column 0, column 1. In each cycle with no request
outstanding and the request register empty, the lowest pending spare is
handled, provided the report queue has room for one report (section 4.6).
With a free entry, the entry is reserved, the request becomes
outstanding and the register is loaded with the ``SPARE_REQ`` head:
destination (0,0) port ``EP_ALLOC``, source ``(x_i, y_i)`` port
``EP_CLUSTER``, length 1, tag the sequence number, and
``spare_req_fields_t`` with ``cluster_i`` and the repair. A column repair
carries the physical column in address bits [7:0]. Without a free entry the
spare is dropped with ``no_entry``, the SRAM is marked unrepaired and
NO_ENTRY is reported.

With the enable set, the chosen spares become a four-bit enter mask if the
free entries, 32 less the entry count, are at least as many as the chosen
spares. Otherwise nothing is queued, ``no_entry`` is set, the SRAM is marked
and one NO_ENTRY is reported. The lowest spare of the enter mask is written
in every cycle as a soft queued entry into the lowest free entry, and the
cycle that writes the last one requests a chain load. No other writer takes
a free entry meanwhile, because boot records end before the first result
and reservations need a pending spare, so the count checked at intake holds.

A registered scan keeps the lowest soft queued entry and its index. It lags
the table by one cycle, which is safe because an entry leaves soft queued
only by being requested, and no further request follows before the answer.
In each cycle with no request outstanding, the request register empty, no
pending spare and room for one report, a valid scan loads the register from the scanned entry's
repair, the entry becomes soft requested and the request becomes
outstanding. The index of the entry behind the outstanding request is kept,
and a flag tells whether it is reserved or soft.

``lrc_busy_o`` is high until the boot is finished, while a spare is pending
or being entered, and while a request for a reserved entry is outstanding,
so a result waits in the BIRA until every fuse record is in the table.

A ``SPARE_GRANT`` or ``SPARE_REFUSE`` is accepted when a request is
outstanding and the tag equals the sequence number. Every other answer is
dropped and counted. On acceptance the sequence number is incremented, the
timer stops and the retry count clears. A grant makes the entry granted, and
requests a chain load only when the entry was reserved. A refusal of a
reserved entry frees it, marks the SRAM and reports REFUSED with the reason.
A refusal of a soft requested entry makes it soft refused and reports
SOFT_REFUSED with the reason.

4.3 Repair ready
----------------

``repair_ready_o`` is a shallow AND of flops: boot finished,
``chain_loaded_o``, an empty enter mask, and then either a request at its
retry limit outstanding, or no pending spare, no reserved request
outstanding and ``bira_busy_i`` low. The flag of a request at its retry
limit is set with the RETRY_LIMIT report and cleared by an accepted answer
and by a RESTART resend. Every event that makes the signal fall (a result
taken, the last soft entry written, an accepted grant of a reserved entry)
changes one of these flops at the same edge as the load request that
follows, and the chain's pending flag is set at that edge, so the signal has
no high cycle between a repair and its load.

4.4 Retry
---------

The timer starts at 1 when the NI takes the packet and counts every cycle.
The timeout and the limit are copied from ``LRC_RETRY_TIMEOUT`` and
``LRC_RETRY_LIMIT`` at that moment. When the timer has reached the timeout
``T`` and no answer is accepted in that cycle, the same packet is offered
again if fewer than the limit resends were made, and the resend is counted.
Otherwise the retry-limit bit is set, RETRY_LIMIT is reported and the timer
stops with the request still outstanding. A timeout of 0 acts as 1.

``RESTART`` clears the retry count and offers the packet again. If the
previous copy still waits in the request register, that copy is the resend
and nothing more is sent. The timer starts again when the NI takes the
packet. The meeting points are resolved in the order accepted answer,
``RESTART``, timer expiry.

4.5 Timing
----------

The timing of the mailbox side with a ready NI is given below. A signal high
from edge ``e`` is high in the cycle that follows ``e``.

==================================================  ==========================
Event                                               Edge
==================================================  ==========================
Result taken                                        ``t``
``SPARE_REQ`` for the first chosen spare offered    from ``t + 1``, enable clear
Soft entry ``j`` of ``k`` written, enable set       ``t + j``
Chain load requested, enable set                    ``t + k``
``SPARE_REQ`` for the first soft entry offered      from ``t + 3``, none outstanding
Answer taken from ``rsp_flit_i``                    ``a``
Next ``SPARE_REQ`` of the same result offered       from ``a + 1``
``LRC_REPORT`` for a refusal offered                from ``a + 1``
``SPARE_REQ`` taken by the NI                       ``e``
Resend offered, timeout ``T``                       from ``e + T``
==================================================  ==========================

4.6 Reports
-----------

At most one report arises in a cycle, because boot ends before the first
result, answers and expiries need a request outstanding, spare steps need
none, and a result is not taken in a cycle of an accepted answer or an
expiry. Reports wait in a queue of three entries. The head of the queue is
loaded into the message register only while the report credit is held. The
credit is set by reset and by ``report_credit_i`` and cleared when a report
is loaded. A waiting ``COMPL`` goes ahead of a report without the credit
and behind one with it.

The claims on the queue are the reports in it and one for an outstanding
request, whose answer may cause a report. Room for ``n`` reports means that
the claims plus ``n`` are at most 3. The needs of each source are listed
below. An accepted answer uses the claim of its request, so ``rsp_ready_o``
never waits for the queue, and the single ``BOOT_COUNT`` report arises
before any other claim exists.

==================================  ===========================================
Source                              Room needed, else it waits
==================================  ===========================================
Spare step (request or NO_ENTRY)    1
Soft request                        1
Expiry at the retry limit           1, besides the request's own claim
Result taken                        2, its own report and a soft request of
                                    the same cycle
Accepted answer                     none
``BOOT_END`` below the records      none
==================================  ===========================================

The report fields are listed below.

==============  =========================  ==================  ======  ========
Event           Cause                      ``seq``             SRAM    Reason
==============  =========================  ==================  ======  ========
RETRY_LIMIT     Expiry at the limit        Outstanding number  Yes     0
REFUSED         Refusal, reserved entry    Refused number      Yes     Yes
UNREPAIRABLE    Unrepairable result        Next number         Yes     0
NO_ENTRY        Spare without an entry     Next number         Yes     0
BOOT_COUNT      Marker below the records   Next number         0       0
SOFT_REFUSED    Refusal, soft entry        Refused number      Yes     Yes
==============  =========================  ==================  ======  ========

5. Repair chain
===============

5.1 Loads
---------

A load is requested by the end of boot, an accepted grant of a reserved
entry, the write of the last soft entry of a result, a rise of
``pwr_ok_i`` (power good in the first cycle after reset counts as one) and
``RELOAD``. A rise always finds the loader idle and starts a load in its own
cycle unless ``mbist_run_i`` is high, in which case it sets the pending flag.
The other requests set the flag. A load starts in a cycle with the flag set,
no load running, ``pwr_ok_i`` high and ``mbist_run_i`` low, and clears the
flag. The MBIST raises ``mbist_run_i`` from flops at the edge that starts a
run, and the loader is idle and no load is pending in the cycle before, so
no load starts or shifts while the run drives the test bus. A
request in the start cycle sets it again, because an entry written in that
cycle may miss the first word.

The run's ``COMPL`` waits for ``repair_ready_o`` from the cycle that ends at
edge ``m + 8`` of the MBIST document, the last cycle with ``mbist_run_i``
high. A load requested at that edge or later starts after the run but is
not waited for when ``repair_ready_o`` was high in that cycle. A ``RELOAD``
taken at edge ``c`` requests its load at ``c + 1``, so the outcomes at the
end of a run without failing words are as below. ``u`` is the edge at which
the wrappers sample the load's ``update``.

======================  ==============================  ====================  ======================
``RELOAD`` taken        ``u``                           Run's ``COMPL``       ``RELOAD``'s ``COMPL``
======================  ==============================  ====================  ======================
``m + 6`` or earlier    ``m + 40 * Srams + 13``         from ``u + 2``        from ``u + 2``
``m + 7``               ``m + 40 * Srams + 13``         from ``m + 9``        from ``u + 2``
``m + 8``               ``m + 40 * Srams + 14``         from ``m + 9``        from ``u + 2``
``m + 9``               ``m + 40 * Srams + 15``         from ``m + 9``        from ``u + 2``
======================  ==============================  ====================  ======================

The word of SRAM ``s`` is built in three stages. The first registers which
applied entries name SRAM ``s``. The second registers, for each of the
four spares, the lowest of those entries with that kind and spare. The third
selects the address of each such entry and registers the 40-bit word. The
later stages read the live table, which is safe because an applied entry
never changes its repair and never stops being applied. The last SRAM's word is built during the fill, and every other
word while the word before it shifts.

A fall of ``pwr_ok_i`` in any cycle of a load returns the loader to idle,
drops ``shift`` and ``update`` in that same cycle and leaves a load pending.
``chain_loaded_o`` is high while the last load completed, nothing is pending
or running and ``pwr_ok_i`` is high. The completed flag clears in every cycle
with ``pwr_ok_i`` low, so ``chain_loaded_o`` stays low in the cycle of a rise.
The rise cycle is the start cycle of its load, so the first shift comes 4
cycles later and ``update`` ``Srams * 40 + 4`` cycles later.

5.2 Timing
----------

A load takes ``Srams * 40 + 5`` cycles from its start to the ``update``
pulse, both included: 1 start cycle, 3 fill cycles, ``Srams * 40`` shift
cycles and 1 update cycle. That is 645 cycles in the small build and 2,565 in
the large one. The edges from an accepted grant ``g`` with the loader idle
and ``mbist_run_i`` low are given below.

==================================================  ==========================
Event                                               Edge
==================================================  ==========================
Grant taken from ``rsp_flit_i``                     ``g``
Fill of the first word                              from ``g + 1``
``shift`` high, bit 39 of SRAM ``Srams - 1``        from ``g + 4``
Last shift sampled by the chain                     ``g + 40 * Srams + 4``
``update`` high, one cycle                          from ``g + 40 * Srams + 4``
``update`` sampled by the wrappers                  ``g + 40 * Srams + 5``
``chain_loaded_o`` high                             from ``g + 40 * Srams + 5``
==================================================  ==========================

``LRC_CHAIN[31:16]`` takes the ones sampled on ``repair_data_i`` at the shift
edges of a load and is written when the load completes. An aborted load
leaves both chain counts unchanged.

6. Registers and commands
=========================

6.1 Registers
-------------

The registers are listed below. Offsets are in the LRC window (``0x300``).
A write to a read-only register, an unaligned offset and an unlisted offset
answer with ``error`` and change nothing.

==============  ======================  ====  ==========================================================
Offset          Name                    Type  Contents
==============  ======================  ====  ==========================================================
``0x00``        ``LRC_STATUS``          RO    ``lrc_status_t``
``0x04``        ``LRC_RETRY_TIMEOUT``   RW    [15:0] timeout in cycles, reset 1,024
``0x08``        ``LRC_RETRY_LIMIT``     RW    [3:0] resends before the retry-limit report, reset 3
``0x0C``        ``LRC_COUNTS``          RO    [7:0] answers dropped, [15:8] resends, [23:16] analyses
                                              discarded, each saturating at 255
``0x10``        ``LRC_UNREPAIRED0``     RO    SRAMs 31 to 0
``0x14``        ``LRC_UNREPAIRED1``     RO    SRAMs 63 to 32
``0x18``        ``LRC_LAST``            RO    [5:0] SRAM, [7:6] verdict, [9:8] row spare mask,
                                              [11:10] column spare mask
``0x1C``        ``LRC_CHAIN``           RO    [15:0] loads completed, saturating, and [31:16] ones of
                                              the last completed load
``0x20``        ``LRC_CONFIG``          RW    [0] soft-repair enable, reset 0
``0x80+4i``     ``LRC_ENTRY[i]``        RO    [17:0] repair, [20:18] state
==============  ======================  ====  ==========================================================

``LRC_LAST`` verdicts are 0 before the first result, 1 no fail, 2 repair
chosen and 3 unrepairable. ``LRC_UNREPAIRED`` keeps all 64 bits in both
builds, because the MBIST does not check the SRAM number against the build.
A clear and a new event in the same cycle leave the event's bit set.

6.2 Commands
------------

A command is taken into the one-deep buffer and decoded in the next cycle.
Its ``COMPL`` carries unit LRC, the command's tag and ``info`` zero. The
buffer is freed when the ``COMPL`` is loaded into the message register, which
gives reports priority. The commands are listed below with their timing from
the edge ``c`` that takes the command.

===========  ========================================================  ===================
Command      Effect and status                                          ``COMPL`` offered
===========  ========================================================  ===================
RESTART      OK and a resend with a request outstanding, else ERROR     from ``c + 2``
RELOAD       OK after the first load that starts later, ABORTED when    from ``u + 2``
             power is low at decode or falls before its ``update``
CLEAR        OK, sticky bits, ``no_entry`` and ``LRC_UNREPAIRED``       from ``c + 2``
             cleared
other        ERROR, including a type other than ``LRC_CMD``             from ``c + 2``
===========  ========================================================  ===================

``u`` is the edge at which the wrappers sample ``update``. When
``pwr_ok_i`` is low from edge ``f``, the ``COMPL`` of an aborted ``RELOAD``
is offered from ``f + 3``, or from ``c + 3`` when power is already low at
decode.

7. Assertions
=============

Every module carries concurrent assertions through the project's macros.
They check the valid and ready handshakes of the command, message and REQ
streams, that an offered result holds its data while it stays offered (the
BIRA may withdraw a result that it discards), one command in the buffer at a
time and one ``COMPL`` for it, that a request is made only with none outstanding and only after boot,
that an accepted answer's tag equals the outstanding number, that the entry
behind an outstanding request is reserved or soft requested and that a soft
request names a soft queued entry, that a soft result is entered only with
enough free entries, that ``repair_ready_o`` is low while a soft entry waits
to be entered or its load is pending, that the timer
runs only with a request outstanding and the packet taken, that at most one
report arises a cycle and only with room, that entries are filled only into
a free entry and updated only from reserved, that the entry count stays at
or below 32 and equals the entries not free, that the chain never shifts or
updates while ``pwr_ok_i`` is low, that ``update`` follows exactly
``Srams * 40`` shifts, that ``chain_loaded_o`` is high only with power
good, that no load starts, shifts or updates while ``mbist_run_i`` is high,
that the claims on the report queue never exceed its 3 entries, that a
report is loaded only with the credit and a credit arrives only while none
is held.

8. Implementation
=================

The entry table, the compare pipeline and the shift register are flops. The
widest logic in one cycle is the 32-entry priority encoder that feeds an entry
write, and the lowest-entry select of the compare pipeline. The lowest soft
queued entry is found by a second encoder whose result is registered, so it
stays off the request path. ``make synth-tile`` synthesizes the unit alone
for the slow ASAP7 corner at 2.78 ns, with 500 ps of delay on every input and
output, and met the clock with 962 ps of worst setup slack for ``Srams = 64``
(7,486 cells, 1,415 of them registers). That figure was measured before the
chain hold and the report credit were added, and was not measured again.
