===================================
hw_alloc Spare Allocator and Fuses
===================================

1. Design
=========

hw_alloc owns the repair fuse store. It reads every fuse record at boot,
rebuilds its accounting from them, sends each cluster its records and an
end-of-boot marker and answers the clusters' spare requests. Granted records
are programmed into the fuse macro behind the answers, either at once
(program on grant) or when a host writes a fuse commit, and every bit that
does not read back blown is pulsed again up to a retry limit. The rules it
follows are those of the Interface Specification (sections 3.4, 9.2, 12 and
13) and of the Mailbox Protocol document.

A copy of every record (the shadow) is kept in flops, next to a two-bit state
per record (free, owned, lost or waiting). The free bitmap is decoded from the
states, and the free, lost and waiting counts are counters, so no cycle
counts records. Per cluster the unit keeps the records owned, the active
quota and cap, the last sequence number and the stored answer. The total
unused quota is a counter as well. Requests go through a three-stage
pipeline that takes one request every cycle. A fuse controller works behind
it on the records marked waiting, while program on grant is set or a fuse
commit runs, and takes the pipeline's find-first only in a cycle in which the
allocate stage holds no new request. The controller times each macro access
itself from the fuse timing register.

The unit is split into the modules listed below.

=======================  ===================================================================
Module                   Contents
=======================  ===================================================================
``hw_alloc``             Unit top, outbound RSP queue (``hw_fifo``, 2 entries), source
                         select of that queue, accounting assertions
``hw_alloc_pipe``        Stages S1 classify, S2 allocate and S3 commit, per-cluster table,
                         unused-quota counter, answer packets
``hw_alloc_settings``    Settings commit: drain, sum, check and apply
``hw_alloc_store``       Record shadow, record states, free, lost and waiting counts
``hw_alloc_fuse``        Boot read and classification, fuse commit, programming, retry
                         rounds, judgement and relocation
``hw_alloc_fuse_port``   Macro access: setup, strobe or pulse, hold and recovery cycles
``hw_alloc_dist``        Boot distribution of owned records and markers
``hw_alloc_regs``        Register window, staged settings, fuse control and timing, sticky
                         status, counts and interrupt events
``hw_alloc_find``        Find-first set bit with a log-depth prefix, for any width
``hw_alloc_pkg``         Sizes, stage contents and the head and endpoint helpers
``hw_secded_enc``        SEC-DED encoder of a record (common piece)
``hw_secded_dec``        SEC-DED decoder of a record (common piece)
=======================  ===================================================================

2. Ports
========

The parameters are ``MeshX``, ``MeshY``, ``Srams`` and ``FuseRecords``, with
``Clusters`` their mesh product. ``FuseRecords`` must be a power of two.
``StrobeReset``, ``PulseReset`` and ``RecoveryReset`` set the reset value of
``ALLOC_FUSE_TIMING``. They default to the macro's longest times, and only
the formal harness shortens them. The
ports are listed below. All are synchronous to ``clk_i``.

==================  ====  ==================  ==============================================
Port                Dir   Type                Description
==================  ====  ==================  ==============================================
``clk_i``           in    logic               Fabric clock, 360 MHz
``rst_ni``          in    logic               Reset, asynchronous assert, synchronized release
``reg_req_i``       in    ``reg_req_t``       Register request for the window 0x800 to 0xFFF
``reg_rsp_o``       out   ``reg_rsp_t``       Answer in the cycle after the request, from a flop
``lock_owner_i``    in    ``host_e``          Current lock owner
``req_valid_i``     in    logic               Inbound REQ flit from the allocator NI
``req_ready_o``     out   logic               Flit taken
``req_flit_i``      in    ``pkt_flit_t``      Flit, whole packets in arrival order
``rsp_valid_o``     out   logic               Outbound RSP flit to the allocator NI
``rsp_ready_i``     in    logic               NI takes the flit
``rsp_flit_o``      out   ``pkt_flit_t``      One-flit packet, head fully formed, from the queue
``fuse_req_o``      out   ``fuse_req_t``      Fuse macro strobe and fields, from flops
``fuse_rsp_i``      in    ``fuse_rsp_t``      Fuse macro read data
``irq_event_o``     out   logic [7:0]         Bits 6 and 7 only, one-cycle pulses from flops
==================  ====  ==================  ==============================================

``req_ready_o`` is low in reset, during the boot read and distribution, and
while a settings commit holds requests out. ``rsp_valid_o``, ``fuse_req_o``
and ``irq_event_o`` are zero in reset. The head of every RSP packet carries
``dst`` the cluster endpoint, ``src`` (0,0,``EP_ALLOC``), length 1 and
``la_port`` zero.

3. Request pipeline
===================

3.1 Stages
----------

The stages are registers holding one request each, as listed below.

=====  ==========  ========================================================================
Stage  Name        Work
=====  ==========  ========================================================================
S1     classify    Checks the flit (head and tail, ``SPARE_REQ``, length 1, source a
                   cluster endpoint of the build, cluster field equal to the source),
                   reads the cluster's table entry, classifies new, duplicate or stale,
                   drops stale and malformed flits and evaluates rows 1 to 3 of the grant
                   rule from owned, quota and cap
S2     allocate    Find-first over the free bitmap, row 4 from the free count and the
                   unused-quota counter, decision, and for a grant the take of the record
                   (state owned, free count and, for a reserved grant, the unused quota
                   decremented) as the request leaves
S3     commit      Writes last tag, stored answer and owned count, writes the record into
                   the shadow with its check field, marks it waiting, and pushes the
                   answer into the RSP queue
=====  ==========  ========================================================================

A duplicate passes S2 and S3 with the answer read in S1 and touches no state.
Its repair field is copied from the duplicate. A malformed flit sets
``protocol_error`` and a stale request counts in ``ALLOC_COUNTS[23:16]``.
Both leave S1 in the cycle they are judged, so S1 takes the next flit in the
same cycle.

3.2 Stalls
----------

The pipeline has the three stalls of the Mailbox Protocol (section 6.2) and
no forwarding:

* S1 holds a well-formed request while S2 or S3 holds one of the same
  cluster. The check is made before the classification, so a duplicate close
  behind its original waits and is then classified against the new
  ``last_tag``.
* S3 leaves only while the RSP queue is not full. ``hw_fifo`` judges this from
  its count flop, so a packet leaving the queue in the same cycle does not let
  S3 move. S2 and S1 move only into a stage that is empty or leaving.
* A settings commit closes the intake (``req_ready_o`` low) until S1 to S3 are
  empty, and keeps it closed while the setting is checked and applied.

3.3 Timing
----------

The pipeline's figures are given in the next table. They were measured in
simulation and agree with the latency that the unit testbench reports.

===================================================  ==============================
Figure                                               Value
===================================================  ==============================
Requests taken                                       One a cycle
Flit taken to ``rsp_valid_o`` with no back-pressure  4 cycles
RSP queue                                            2 packets
Settings commit, pipeline already empty              4 cycles (one more for each
                                                     setting written in its sum
                                                     cycle)
===================================================  ==============================

4. Records and accounting
=========================

The states of the records are those of ``record_state_e``. The writers of the
store never meet on one record in a cycle, so each record has one next-state
choice:

* the boot read writes every record once, in record order, before any other
  writer runs,
* S2 takes a free record for a grant or for a relocation (state owned, data
  still blank),
* S3 writes the data of the record its grant took and marks it waiting, and
  the store writes the data of a relocated record in the cycle after its take
  and marks it waiting,
* the fuse controller ends a waiting record as owned, or as lost with the
  record it read back.

A granted record therefore reads as owned for the one cycle between S2 and
S3, and as waiting from S3 until its programming ends. A relocated record
reads as owned for one cycle too, and the waiting count includes it from its
take, so ``fuse_busy`` does not fall in between. The data write is kept one
cycle behind the take because the find-first of S2 is the long path of the
unit, and it must not also drive the write enables of the shadow. For the
same reason the free and waiting counts are not stepped by the take itself.
S2 also gives the take before the find-first, and the store gates it with the
free count, which is not zero exactly when a record is free. After reset every
record is blank and free and the free count is ``FuseRecords``. The boot read
then replaces each record in turn.

The unused-quota counter is loaded by an accepted commit and decremented by
each grant from the reservation in S2. The owned count of a cluster is
incremented by the boot read for each of its records and by S3 for each
grant. A repair whose relocation found no free record keeps its owner's
count without a record.

5. Settings
===========

``ALLOC_SETTING`` holds the staged quota and cap of every cluster.
``ALLOC_CTRL[0]`` starts a commit. A commit before the boot distribution has
ended is rejected at once. Otherwise the commit runs through the states
listed below, and ``commit_pending`` is high from the first to the last.

=========  ===========================================================================
State      Work
=========  ===========================================================================
IDLE       Waits for a commit. A commit while another is pending has no effect.
DRAIN      Intake closed. Waits until S1 to S3 are empty.
SUM        Sums max(quota, owned) and max(0, quota - owned) over the clusters with two
           balanced adder trees and checks every quota against 28, into registers.
           A setting written in this cycle repeats the state, because the sums would
           no longer match the staged setting.
CHECK      Accepts if every quota is legal and the first sum is at most
           ``FuseRecords`` less the lost records. An accepted setting becomes active
           and the second sum is loaded into the unused-quota counter. A rejected one
           sets ``settings_reject``.
=========  ===========================================================================

Relocations are held off in SUM and CHECK, so neither the lost count nor the
free count changes under the check.

6. Boot
=======

6.1 Boot read
-------------

After reset the fuse controller reads records 0 to ``FuseRecords`` - 1 in
order, one request at a time. The record read is registered at the ack,
decoded by ``hw_secded_dec`` in the next cycle into registers, and classified
in the cycle after, which also starts the next read. The classification
follows the Interface Specification, section 12.2. Row 5 compares the owner's
count so far with 28. The shadow receives the corrected record of an owned
record and the raw record of the others, and the free, lost and owned counts
are updated as each record is written.

A record takes the read strobe plus 4 cycles: the start, setup and hold
cycles of the access (section 7.1), and the cycle in which it is reported
done. At the reset timing of 63 cycles a record takes 67 cycles, and the
boot read of the small build about 2,160 with the recovery wait after reset,
unless a host shortens the strobe while it runs.

6.2 Boot distribution
---------------------

When the boot read ends, ``hw_alloc_dist`` copies the bitmap of owned records
and sends, in record order, one ``BOOT_RECORD`` for each with a find-first
over the bits not yet sent, then one ``BOOT_END`` per cluster in cluster order
with the cluster's owned count. Each message takes one cycle while the RSP
queue has room, so the distribution takes one cycle for the start, one per
owned record and one per cluster. ``boot_done`` is set in the cycle after the
last ``BOOT_END`` is queued, and the pipeline opens then. The cluster
endpoint of a record's owner is found by comparing the owner with the
constant grid of the mesh, without a divider.

7. Fuse controller
==================

7.1 Macro access
----------------

``hw_alloc_fuse_port`` runs one access at a time through the states IDLE,
SETUP, STROBE, HOLD and RECOVER. The start of an access loads the fields into
the request flops with the strobe low and copies the strobe or pulse length
and the recovery from ``ALLOC_FUSE_TIMING``, so a later write changes only
the next access. SETUP raises the strobe, STROBE holds it for the loaded
number of cycles, and HOLD keeps the fields with the strobe low and
registers ``rdata`` at its end. The access is reported done in the next
cycle. After a pulse, RECOVER adds cycles until the strobe has been low for
at least the recovery time by the time the next strobe rises. The next
access can start in the cycle in which the last one is reported done, so
the strobe is low for at least 3 cycles between two accesses. The port
leaves reset in RECOVER with the longest recovery loaded, because the reset
may have cut a pulse.

7.2 States
----------

The fuse controller's state machine is listed below.

==============  ============================================================================
State           Work
==============  ============================================================================
BOOT_START      Starts the read of record 0
BOOT_READ       Waits for the decoded record, classifies it and starts the next read;
                after the last record goes to DISTRIBUTE
DISTRIBUTE      Waits until the boot distribution has ended
IDLE            While program on grant is set or a fuse commit runs, picks the lowest
                waiting record with a find-first
LOAD            Copies the record's shadow into the target, the bits to pulse (all ones of
                the target except [24:22]) and the retry limit, and clears the round count
BLOW            Pulses the lowest bit left, one access each, then reads the record back
VERIFY          Waits for the decoded read and decides the next step (section 7.3)
RELOCATE        Asks the pipeline for a free record and holds the request until the
                pipeline takes it
==============  ============================================================================

7.3 Rounds and judgement
------------------------

In the data phase VERIFY compares the record read with the target outside
[24:22]. A bit blown that the target has clear ends the phase. Bits of the
target still unblown are loaded as the bits to pulse and BLOW runs again
while the round count is below the limit, and the round count is
incremented. When the data bits match, the markers are loaded and the
marker phase starts. In the marker phase VERIFY pulses the unblown markers
again in the same way while rounds remain. Every other outcome is judged
from the boot read's classification of the same read, which the decode
stage has already made: a record that classifies as owned with exactly the
target is programmed, and any other fails and goes to RELOCATE.

A programmed record is marked owned and counted in ``ALLOC_FUSE[7:0]``. A
failure is counted in ``ALLOC_FUSE[15:8]`` when it is found, and a record
that used a round in ``ALLOC_FUSE[23:16]`` when it ends. In RELOCATE the
failed record is marked lost, with the record read back as its shadow, in
the same cycle in which the pipeline takes the replacement and marks it
waiting, so the waiting count never passes through zero in between. The
pipeline takes the request in a cycle in which S2 holds no new request and
no settings commit is in SUM or CHECK. If no record is free, the repair
stays unprogrammed, ``fuse_no_spare`` is set and the repair's owner keeps its
count.

7.4 Fuse commit
---------------

An accepted fuse commit sets the active flag and clears the commit's counts.
The flag falls in a cycle in which the controller is in IDLE, the waiting
count is zero and S3 writes no grant, so a grant answered while the commit
is active is always programmed by it. The end raises interrupt bit 7. Outside
a commit, bit 7 is raised when a record ends and no record is left waiting.
The register window refuses a fuse commit before ``boot_done`` or while the
flag is set, and a timing write while the flag is set.

7.5 Programming time
--------------------

A record takes one access for each bit of the target that is one outside the
markers, three marker accesses and two reads, and one access for each bit
pulsed again and one read for each round. An access takes its strobe or pulse
plus 3 cycles, a pulse at least the recovery time plus its length, and each
read 2 more for its decode and decision.

8. Registers and interrupts
===========================

The register window follows the Interface Specification, section 9.2, and
the answer to each access follows the rules below.

* An address that is not in the map, not word aligned, an ``ALLOC_SETTING``
  or ``ALLOC_ACTIVE`` index at or above ``Clusters``, or an ``ALLOC_SHADOW`` or
  ``ALLOC_STATE`` index past the last record answers with ``error`` and
  changes nothing. Addresses 0xC00 to 0xFFF are unmapped.
* A write from a host that does not own the lock answers with ``error`` and
  changes nothing.
* A write to a read-only register is ignored without error, and a read of
  ``ALLOC_CTRL`` or ``ALLOC_FUSE_COMMIT`` returns zero.
* A fuse commit before ``boot_done`` or while one is active, and a write of
  ``ALLOC_FUSE_TIMING`` while a fuse commit is active or with a zero strobe,
  a zero pulse or a recovery below 2, answer with ``error`` and change
  nothing else. The refused fuse commit sets ``fuse_commit_refused``.
* ``ALLOC_CTRL[1]`` clears the sticky bits. An event in the same cycle sets
  its bit again, and ``reserve_broken`` is set again in the next cycle while
  the free records are below the unused quota.

The interrupt events are registered, so each is one cycle after its cause.
Bit 6 pulses when ``reserve_broken`` or ``fuse_no_spare`` goes from clear to
set, and bit 7 as given in section 7.4. A clear by ``ALLOC_CTRL[1]`` whose
bit is set again by its cause counts as such a rise, so a host that clears
the bits while the reserve is still short is interrupted again.

9. Reset
========

``rst_ni`` clears the shadow, every record state to free, every count, the
settings, the fuse control, timing and commit registers to their reset
values, the per-cluster table, the staged settings, the sticky bits, the
pipeline and the RSP queue, and starts the boot read again. A strobe or
pulse in progress falls at once. The fuse macro keeps its contents.

10. Assertions
==============

The concurrent assertions of the unit are listed below. They are written
with the project's assertion macros and run in every simulation.

=======================  ===========================================================================
Module                   Properties
=======================  ===========================================================================
``hw_alloc``             Owned count of every cluster equals its owned and waiting records plus
                         its unprogrammed repairs, free records below the unused quota or a
                         ``NO_RECORD`` refusal only after a relocation, RSP handshake, one source
                         of the RSP queue, no request before boot, known fuse and RSP outputs
``hw_alloc_pipe``        Answer handshake, intake only while open, one request per cluster in S2
                         and S3, a grant takes a free record, a refusal inside the quota only
                         when no record is free, a new request in S3 follows ``last_tag``, a
                         duplicate in S3 carries the stored answer, unused-quota counter equals
                         the sum over clusters, owned count under 28 at a grant, relocation and
                         grant never in one cycle, boot counting only with the pipeline empty
``hw_alloc_settings``    Active quotas at most 28, applied only with the pipeline empty, owned
                         and lost counts stable during the check, commits only after boot
``hw_alloc_store``       A take is one-hot on a free record, the counted take and relocation
                         equal the take, S3 writes a taken record,
                         programming ends only on a waiting record, the boot read runs alone,
                         free, waiting and lost counts equal the popcounts of their states
``hw_alloc_fuse``        Markers pulsed only in the marker phase and only after the data bits
                         read back exactly, record in range, programming only of a waiting
                         record with a valid target, rounds within the limit, a record
                         started only with program on grant or a fuse commit, a commit only
                         after boot and ending with nothing waiting, one verdict a record
``hw_alloc_fuse_port``   Start only when idle, fields stable from setup through hold, strobe
                         high exactly in its state and after a setup cycle, no empty strobe
``hw_alloc_dist``        Message handshake, only owned records sent, owners are clusters of the
                         build
``hw_alloc_regs``        One register selected, writes by the owner, requests in the window,
                         fuse commit accepted only after boot and outside a commit, timing
                         frozen during a commit and always legal, reserved bits zero, answer
                         known
``hw_alloc_find``        One-hot result, inside the vector, found flag and index consistent
``hw_secded_enc/dec``    Code words of even parity, one verdict, at most one bit corrected
=======================  ===========================================================================

11. Formal proofs
=================

The harness ``hw_alloc_fv`` in ``formal/alloc`` holds hw_alloc with 2
clusters (``MeshX`` 2, ``MeshY`` 1), 4 SRAMs and 4 records between abstract
caches, an abstract host and an abstract fuse macro:

* Each record of the fuse macro starts, by a free choice made once, blank,
  owned by cluster 0 or 1 with a zero repair, or with one marker bit blown.
  The allocator's timing resets to a one-cycle strobe and pulse and a
  recovery of 2 cycles, the shortest that ``ALLOC_FUSE_TIMING`` accepts
  (Interface Specification, section 13.4), and the port waits the same 2
  cycles after reset. A pulse blows its bit or, by a free choice, does not.
* Each cache keeps its sequence number, one outstanding request and the
  answer it accepted last. In any cycle it may send its current request (a
  new one when none is outstanding, else a retry), a late copy of the
  previous request, a stale number two behind, or a malformed flit, at most
  three copies of each request. The RSP port takes answers at any time.
* The host writes either cluster's setting, ``ALLOC_CTRL`` or any other
  address in the window with any data, at any time.

The properties are listed below. Each is written in the harness as a clocked
assertion of one expression. The ownership, quota and boot properties have
their concurrent counterparts in the RTL (section 10), and the answer
properties theirs in the unit testbench, which checks them at the mailbox
ports in both simulators (section 12). ``NeverRefusedInQuota_P`` is excused
after a relocation, because a record lost after boot may take the last
record that backs a quota (Mailbox Protocol, section 4.1).

=====================================  ==================================================
Property                               Harness assertion
=====================================  ==================================================
A record owned by at most one cluster  ``OneOwner_P``: no grant that a cache takes and
                                       no boot record names a record that the other
                                       cache holds. ``NoSecondGrant_P``: no grant that
                                       a cache takes names a record it already holds.
No cluster refused inside its quota    ``NeverRefusedInQuota_P``: S3 never refuses a new
                                       request of a cluster that owns fewer records than
                                       its active quota, unless a record was relocated
                                       since reset
One answer per distinct request        ``AnswerForSent_P``: an answer that a cache takes
                                       has a copy of its request behind it.
                                       ``RepeatIdentical_P``: every other answer repeats
                                       the last answer taken exactly.
                                       ``RepeatForCopy_P``: each repeat answers a copy
                                       that was sent.
Boot distribution                      ``BootOrder_P``: no ``BOOT_RECORD`` follows the
                                       cluster's ``BOOT_END``. ``BootCount_P``:
                                       ``BOOT_END`` carries the number of
                                       ``BOOT_RECORD`` sent to the cluster.
=====================================  ==================================================

Every property is proved by k-induction. Thirty invariants in the harness
make the quota property inductive: the free count against the record states,
the unused-quota counter against the quotas and owned counts, the record
accounting (free, lost and owned counts against the number of records) and
the backed reservation while no record was relocated, the registered sums of
a commit in its check state, the stage contents of S2 and S3 against the
table, the ceiling, and the order of the boot read and of the fuse
controller's reads and writes. They are proved with it.

The ownership, boot and answer properties are proved together over 3 steps,
with those thirty invariants and thirty-two more, which tie each cache to the
table, the pipeline, the RSP queue and the records:

* The table's last tag is one behind the cache's sequence number, or level
  with it while the new answer is on its way. In the first case the stored
  answer is the one the cache took last, and in the second a stored grant
  names a record that is neither free nor held by a cache.
* Every request in S2 and S3 and every answer in the RSP queue carries the
  cache's current tag or the one before it, with the repair and answer that
  the cache expects for it.
* A request waiting in S1 was sent at most two numbers behind. It can fall
  three behind only after its cluster's answer was taken while it waited,
  and then no other answer can be taken before it leaves, because the next
  new request is queued behind it.
* The requests and answers in flight with the current tag are at most the
  copies the cache sent of its request, and those with the tag before at
  most the copies of the previous request not yet answered. Each cache has
  at most three copies of a request, and at most two of them cross its
  answer.
* Every record on its way to a cache (a boot record not yet sent or still
  queued, a grant waiting in the RSP queue, a new grant in S3) is held by no
  cache, and no two of them name one record. A record taken by S2 keeps a
  blank shadow until S3 writes it, and a free record is blank, which tells
  the grant in S3 apart from a waiting one. Owned and waiting records name
  a cluster of the build.
* Until ``boot_done`` the owned count of each cluster equals its boot records
  taken, queued and not yet sent, and a queued ``BOOT_END`` carries the
  boot records taken before it. Both markers follow every boot record in the
  RSP queue, so no ``BOOT_RECORD`` is queued after ``boot_done``.

Each harness cache counts the copies of its last answered request that were
sent before the answer was taken, so that the cover statements tell a repeat
for such a crossing copy from a repeat for a copy sent afterwards. The cover
statements are listed below with the step from reset at which they were
reached. The ``reach`` task holds the first four on 4 records, and the
``cover`` task the other two on 2 records, where the boot read is 10 cycles
shorter. A cover statement that is not reached fails its task.

===================  ===============================================  =====
Cover statement      Event                                            Step
===================  ===============================================  =====
``Refused_C``        A cache takes a refusal                          33
``Granted_C``        A cache takes a grant                            37
``RetryAnswered_C``  A repeat answers a copy sent after the answer    38
                     was taken
``RetryCrossed_C``   A repeated grant answers a copy that was sent    40
                     before the grant was taken
``RefusedPool_C``    A cache takes a ``POOL`` refusal, 2 records      27
``Relocated_C``      A failed record is relocated, 2 records          47
===================  ===============================================  =====

The boot read of 4 records takes 20 cycles at the harness's timing. The
first grant needs the boot distribution and a settings commit as well, so it
is taken at step 37.

The tasks are run from the repository root with ``sby -f -d
build/formal/alloc-TASK formal/alloc/alloc.sby TASK``, and ``make formal``
runs each as a target of its own. The times below are wall times, measured
with one task run at a time on the 8-core machine while other jobs held a
load average of 23 to 43. Each task used one core, and its processor time
was within 15% of its wall time.

.. list-table::
   :header-rows: 1
   :widths: 12 40 18 30

   * - Task
     - Properties
     - Method
     - Result
   * - ``prove``
     - ``OneOwner_P``, ``NoSecondGrant_P``, ``BootOrder_P``, ``BootCount_P``,
       ``AnswerForSent_P``, ``RepeatIdentical_P``, ``RepeatForCopy_P`` and the
       62 invariants, 4 records
     - k-induction, depth 3 (bitwuzla)
     - Proved, unbounded, 26 s
   * - ``induct``
     - ``NeverRefusedInQuota_P`` and the 30 invariants, 4 records
     - k-induction, depth 4 (yices)
     - Proved, unbounded, 11 s
   * - ``induct8``
     - the same, 8 records
     - k-induction, depth 4 (yices)
     - Proved, unbounded, 16 s
   * - ``reach``
     - the four answer cover statements, with the answer properties checked
       along each trace
     - cover, depth 44 (yices)
     - All reached by step 40, 1 min 39 s
   * - ``cover``
     - ``RefusedPool_C``, ``Relocated_C``, 2 records
     - cover, depth 52 (yices)
     - Both reached by step 47, 2 min 39 s

The proofs hold for 2 clusters and 4 records (8 for the quota), with caches
that send at most three copies of a request and only the current, previous
or a two-behind tag. The larger builds are checked by simulation only.

12. Verification status
=======================

The unit is linted with Verilator (``-Wall``) and slang and passes the
synthesis lint for latches, loops and undriven or multiply driven nets, in
both builds. With the timed fuse port the unit's own tests (``alloc_``)
pass in both simulators, and the top-level repair and path tests
(``repair_``, ``path_``) pass in the team's simulator. In Verilator the
repair tests of the small build and ``path_mbist_apb``, ``path_reset_fabric``
and ``path_all_clusters`` pass, and the other path tests and the large-build
repair tests were not run after the change. The tests run with program on
grant set and no retry round, so the fuse commit, the retry rounds and the
timing register are checked by the assertions of section 10 only, and the
Known Issues list them. Of the other top-level tests only
``top_first_cycle``, ``top_fabric_reset``, ``job_reset`` and ``fence_lrc``
were run after the port change. Later, ``job_irq_alloc`` and
``job_irq_alloc_large`` (Host Access Path Top-Level Tests, section 7.4) ran
fuse commits with one retry round at the top level, with a record that
fails, its relocation and a failure with no record left, and compared every
fuse operation with the reference model.

The unit testbench checks the answer properties at the mailbox ports with
concurrent assertions, in both simulators and in every ``alloc_`` test.
Per cluster and tag it counts the copies of a request taken and the answers
given. No answer may come without a copy still owed one, every repeat must
equal the first answer in its grant or refusal and its record or reason, and
a first grant must name a record that no grant or ``BOOT_RECORD`` has named
since reset. The four answer cover statements of section 11 stand beside
them as cover properties.

Synthesized alone for the large build by the block synthesis script of the
flow (tools README), at the slow ASAP7 corner with
the constraints of hw_top and 700 ps input and output delays, the unit with
the fuse commit, the timed port and the retry rounds met the 2.78 ns clock
with 258 ps to spare, and 135 ps by the script's estimate of the layout. It
has 33,480 cells. Its longest path runs from the distribution's unsent
bitmap through the 128-bit find-first into the RSP queue. The path from the
record states into the free count, which missed the clock by 43 ps before
the counted take of section 4, now has 1,028 ps to spare.
