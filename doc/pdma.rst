=======================
hw_pdma Pattern DMA
=======================

1. Design
=========

hw_pdma runs the test jobs of the clusters. It fetches job descriptors from
one ring per cluster, checks them and offers the well-formed ones to the
scheduler. For an admitted job it reads the pattern data over its AXI4
master into a staging buffer and hands the job's ``SCAN_SETUP`` and
``SCAN_DATA`` packets to the scheduler, which chooses and streams them. It
takes the scheduler's job events, counts each job's results, writes every
failing result to the miscompare log and, at the end of the job, writes the
job's status into its descriptor. The rules it follows are those of the
Interface Specification (sections 9.2, 10.2, 10.3 and 14).

Each cluster has a ring engine with the ring registers, the job in progress
and its counts. The engines share one read path, one staging buffer of 32
slots, one flit output and one write path. Reads and writes use AXI ID 0, so
responses return in issue order and a FIFO of the transfers in flight tells
each beat where it belongs. Every read has its destination reserved when it
is issued, a staging slot for pattern data or the descriptor buffer for a
descriptor, so ``r_ready`` is never low outside reset. A slot holds the 64
bytes of one ``SCAN_DATA`` packet. Slots are linked into one list per
cluster in read order, and since the reads return in that order, the ready
slots of a cluster are always the oldest of its list.

Job events are taken one every cycle. Nothing in the event path waits for
the AXI write channel. Failing results queue for it in a buffer of 8
records and are dropped when it is full, and the end of each job (its log
answers and status write) is handled by its own ring engine.

The unit is split into the modules listed below.

=====================  ===================================================================
Module                 Contents
=====================  ===================================================================
``hw_pdma``            Unit top, take decode, interface assertions
``hw_pdma_regs``       Register window, log ring registers, counts, interrupt events, with
                       the answer register and write permission in ``hw_reg_answer``
``hw_pdma_ring``       Ring registers and job of one cluster: fetch, job offer, packet
                       offer, results, errors, end status, status write request, head
                       advance
``hw_pdma_read``       AR choice and register, read tracker (``hw_fifo``, 16 entries),
                       R routing, descriptor buffer and check pipeline
``hw_pdma_slots``      Slot states, per-cluster slot lists, refill levels, free slot
                       search
``hw_pdma_stage``      Staging RAM (``hw_ram_1p``, 64 x 256 bits), its access schedule,
                       write queue, word FIFO, taken-packet queues and the flit register
``hw_pdma_log``        Job event register, answer and end decode, log ring tail, log
                       record buffer (``hw_fifo``, 8 entries), records not yet answered
``hw_pdma_write``      AW and W registers, write tracker (``hw_fifo``, 4 entries), B routing
``hw_pdma_pkg``        Sizes, internal formats, register formats, the answers table
=====================  ===================================================================

2. Ports
========

The parameters are ``MeshX`` and ``MeshY``, with ``Clusters`` their
product. The ports are listed below. All are synchronous to ``clk_i``.

==================  ====  ===============================  ===================================================
Port                Dir   Type                             Description
==================  ====  ===============================  ===================================================
``clk_i``           in    logic                            Fabric clock, 360 MHz
``rst_ni``          in    logic                            Reset, asynchronous assert, synchronized release
``reg_req_i``       in    ``reg_req_t``                    Register request for the window 0x600 to 0x7FF
``reg_rsp_o``       out   ``reg_rsp_t``                    Answer in the cycle after the request, from a flop
``lock_owner_i``    in    ``host_e``                       Current lock owner
``axi_req_o``       out   ``axi_req_t``                    AXI4 master requests, valids and readies from flops
``axi_rsp_i``       in    ``axi_rsp_t``                    AXI4 master responses
``job_valid_o``     out   logic [C-1:0]                    Well-formed job offered for admission
``job_cost_o``      out   logic [C-1:0][11:0]              Its cost
``job_admit_i``     in    logic [C-1:0]                    The job is admitted
``job_stop_o``      out   logic [C-1:0]                    No further packet of the job, from a flop
``pkt_valid_o``     out   logic [C-1:0]                    Next packet of the admitted job ready
``pkt_info_o``      out   ``pdma_pkt_t`` [C-1:0]           Its length, answers and last flag
``take_valid_i``    in    logic                            Take the packet of ``take_cluster_i`` offered in
                                                           the cycle before
``take_cluster_i``  in    logic [3:0]                      Cluster of the take
``flit_valid_o``    out   logic                            Flit of a taken packet, from a flop
``flit_ready_i``    in    logic                            The scheduler takes the flit
``flit_o``          out   ``pkt_flit_t``                   Flit, from a flop
``event_valid_i``   in    logic                            Job event from the scheduler
``event_ready_o``   out   logic                            High in every cycle outside reset
``event_i``         in    ``job_event_t``                  Answer or end of a job
``irq_event_o``     out   logic [7:0]                      Bits 4 and 5, one-cycle pulses from flops
``cl_weight_i``     in    logic [C-1:0][3:0]               ``CL_WEIGHT`` of each cluster, registered on entry
==================  ====  ===============================  ===================================================

``job_valid_o``, ``pkt_valid_o``, ``pkt_info_o``, ``event_ready_o`` and
``r_ready`` are decoded from flops only, so no input reaches an output in
the same cycle. While ``rst_ni`` is low every valid and ready output is low
and ``reg_rsp_o`` is zero.

3. Ring engine
==============

3.1 States
----------

Each ring engine steps through the states listed below. ``RING_CTRL[10]``
(job in progress) is set in every state but IDLE.

===========  =====================================================================
State        Work
===========  =====================================================================
IDLE         Asks for a descriptor read while the ring is enabled, not stopped
             and the head differs from the tail
FETCH        Waits for the checked descriptor. A well-formed one goes to READY,
             a malformed one or one whose read failed goes to STATUS with status
             ERROR and cause MALFORMED or AXI_DESC.
READY        Offers the job with ``job_valid_o`` and its cost. An admission goes
             to RUN, an end event to ENDING.
RUN          Offers the ``SCAN_SETUP`` from the cycle after admission, then the
             ``SCAN_DATA`` packets as their slots become ready, and asks for data
             reads until all are issued. An end event goes to ENDING.
ENDING       Frees the job's slots, then waits until every log record of the job
             is answered and fixes the end status (section 3.2).
STATUS       Asks for the status write of words 4 and 5
WAIT_B       Waits for its response, then advances the head, updates
             ``RING_CTRL``, raises the job's interrupt and returns to IDLE
===========  =====================================================================

The next descriptor is fetched only after the head has advanced, so a job
is offered only after the status write of the ring's previous job has been
answered. The address of the descriptor at the head is kept in a register
one cycle behind the base and the head. No fetch is made in the first IDLE
cycle after a job, so the register is always current when it is used.

3.2 End status
--------------

The end status is fixed when the job's last log record is answered. The
first row of the table below that applies decides.

===  ===========================================================  ========  ==================
#    Condition                                                    Status    Cause
===  ===========================================================  ========  ==================
1    The descriptor is malformed                                  ERROR     MALFORMED
2    The descriptor read had an error response                    ERROR     AXI_DESC
3    An error was recorded for the job                            ERROR     of the first error
4    The end event carries FENCED                                 FENCED    NONE
5    The results received differ from ``N``                       ERROR     RESULTS
6    A result failed                                              FAIL      NONE
7    Otherwise                                                    OK        NONE
===  ===========================================================  ========  ==================

The errors recorded for a job, with their causes, are an error response on
a data read (AXI_DATA) or a log write (AXI_LOG), a ``COMPL`` with status
ERROR for one of its ``SCAN_DATA`` packets (SCAN_ERROR) and an end event
with status ERROR (its cause, OVER_BUDGET). Errors of one cycle are taken in
that order. Since the first answer that a job can receive is the one of its
``SCAN_SETUP``, a ``COMPL`` with status ERROR that arrives as the job's first
answer is taken as the set-up's. It ended a run that was in progress and
does not change the job's status. A ``COMPL`` of another status counts
neither as a result nor as an error.

An error response on the status write itself leaves the descriptor as it
was. ``RING_CTRL`` then shows status ERROR, cause AXI_STATUS and bit 24, the
job counts as ended ERROR and interrupt bit 5 is raised instead of bit 4.
The ring stops after a job whose end status is ERROR, after a failed status
write and after a job whose descriptor has the stop bit. A restart written
in the cycle in which such a job ends is overtaken by the stop.

3.3 Errors during a job
-----------------------

A data read error counts while the job is in RUN, and a log write error in
RUN or ENDING. The first one stops the job's reads and its packet offer at
once and frees its ready slots in the second cycle after it. Its slots still reading
are freed when their data arrives, and the data is dropped. A read loaded
into the AR register in the cycle of the error response is still issued, so
the last new read of the job can be raised in the cycle after the error.

The scheduler's take reaches the unit a cycle after its choice, so a take
can arrive in the cycle after the error, for the packet offered in the
cycle of the error. That take is served and its packet is streamed whole.
The ready slots are therefore freed only in the second cycle after the
error, after the take has moved the list's head slot to the stream. In the
cycle after the error the ring also decides on the stop. If the job still
has a packet to offer once that take is counted, and its end event has not
been taken, ``job_stop_o`` pulses once, in the second cycle after the
error, when ``pkt_valid_o`` of the cluster has been low for a cycle. An
error after the last take, or one whose next take is the last, raises no
``job_stop_o``, since the scheduler has already chosen the job's last
packet. The job's ERROR status is written when its end event
arrives. An error response on a read that returns after the job's end event
is counted in ``PDMA_COUNTS`` only.

3.4 Answer count
----------------

Each ``SCAN_DATA`` packet is offered with the count of results of the
Interface Specification (section 14.3) in ``pkt_info_o.answers``. With ``L``
below 8 the count is the bound ``1 + floor(7 / L)``, read from a constant
table in ``hw_pdma_pkg`` by ``L - 1``. With ``L`` of 8 or more it is exact
and comes from the job's running position, held in the registers listed
below.

==================  =====  ===========================  ===========================================
Register            Bits   Loaded with the descriptor   At the take of a ``SCAN_DATA`` packet
==================  =====  ===========================  ===========================================
``window_left_q``   12     ``L``                        ``+ (L - 8)`` when at most 8, else ``- 8``
``first_window_q``  1      1                            Cleared when ``window_left_q`` is at most 8
``window_step_q``   11     ``L - 8``                    Unchanged
``long_window_q``   1      ``L >= 8``                   Unchanged
==================  =====  ===========================  ===========================================

``window_left_q`` is the number of slices from the first slice of the next
packet to the end of its window, 1 to ``L``. The next packet ends a window
when ``window_left_q`` is at most 8, and its count is 1 when, in addition,
``first_window_q`` is clear. A short last packet needs no special case,
because the run ends with window ``N``, so its ``window_left_q`` equals its
slice count (an assertion checks this). The update is one adder per choice
and a compare of ``window_left_q`` with a constant, all from registers. The
take only enables the load, which keeps the late take off the adders.

The position belongs to the job. It is loaded in FETCH with the checked
descriptor, at the edge that loads the job's packet counts, and it moves
only at the takes of the job's ``SCAN_DATA`` packets. The ``SCAN_SETUP``
leaves it unchanged. Every event that ends a job early leaves a stale
position behind, and in each case the next job's fetch reloads it before
that job can offer a packet, as the following table shows.

===================================  ==========================================================
Event                                Effect on the position
===================================  ==========================================================
Data or log error (``job_stop_o``)   No take of the job follows, so the position stops. The
                                     job's end event moves the engine to ENDING, where no
                                     packet is offered.
End event in READY or RUN (fence,    The engine leaves RUN, so the position is not read again
over budget, power fall)             for this job.
``RING_CTRL`` disable or restart     A job in progress runs to its end with its position. A
                                     restart acts only on a stopped ring, which is idle.
``RING_SIZE`` or ``RING_BASE``       Accepted only while the ring is idle and disabled, when
write                                the position is not in use.
Fabric reset (``rst_ni``)            The engine returns to IDLE and the registers reset
                                     (``window_left_q`` and ``window_step_q`` to 0,
                                     ``first_window_q`` to 1, ``long_window_q`` to 0).
===================================  ==========================================================

Packets are offered only in RUN, which is entered only through FETCH and
READY with the job's own descriptor, so no packet is offered with the
position of an earlier job.

4. Reads
========

4.1 Issue
---------

One AR register is loaded while it is empty and the tracker has room. The
tracker entry is taken at the load, so the AR register and the reads in
flight never pass 16 together. A cluster requests a descriptor read in
IDLE, or a data read while its job has reads left and a slot is free. The
requests are sorted into the two levels of section 5.3. The first level has
a round-robin arbiter over the clusters and is served whenever it has a
request. The second level's choice is registered in the cycle before the
load and checked again against the requests of the load cycle, so its
comparison tree does not reach the AR register. Descriptor reads stand in
the first level. The free slot is reserved for the read at the load. Each entry of the
tracker names the cluster, the slot and whether the read is a descriptor. A
beat counter finds each beat's place in the burst, and the last beat frees
the entry. An error response on a data beat is charged to the job unless the
slot was freed by the job's end or error.

``PDMA_STATUS[4:0]`` counts reads from the AR handshake to the last beat, as
the Interface Specification counts them, and ``[12:8]`` keeps the largest
count since the last clear.

4.2 Descriptor check
--------------------

A descriptor read is one beat, which holds words 0 to 3. The beat is
registered in the descriptor buffer, and two pipeline stages follow. The
first computes the end address, the checks of the zero fields, the
alignment, ``N`` and the cost, and the parts of the slice count
``(N + 1) * L``. These are the two halves of ``N * (L - 1)``, split at bit 5
of ``L - 1``, and ``N + L``. The second adds the parts and rounds the packet
count up from the length. The length comparison and the verdict follow from
the second stage's registers. The buffer and the stages take a descriptor
every cycle, so the check never holds the R channel.

5. Staging buffer
=================

5.1 Organisation
----------------

The buffer is one ``hw_ram_1p`` of 64 words of 256 bits, mapped to the
kit's 64 x 256 RAM macro, with one access a cycle and read data in the next
cycle. Slot ``s`` holds words ``2s`` and ``2s + 1``. Slice ``i`` of a packet
sits in word ``i / 4``, bits ``[64 (i mod 4) + 63 : 64 (i mod 4)]``. The
write path collects beats 0 and 1 (or 2 and 3) of a data read into one word
and writes it once. A read gives four flits.

5.2 Access schedule
-------------------

Reads of taken packets have the port first. A complete word waits in a
write queue of three entries for a cycle without a read. The budget of the
port at full rates is given in the next table.

==============================================  ==========================  ===============
Stream                                          Rate                        Port cycles
==============================================  ==========================  ===============
R data at one 128-bit beat a cycle              one word every 2 cycles     1 in 2
Flits at one a cycle, 9-flit packets            2 words every 9 cycles      2 in 9
Both                                                                        13 in 18
==============================================  ==========================  ===============

Reads are issued while the word FIFO, together with a word on its way, holds
fewer than two words. Words arrive at most every other cycle, and a word
waits only while reads hold the port. A search over every sequence of R
beats, takes of packets of 0 to 8 slices and flit stalls at this schedule
found at most three words waiting, counting the word that arrives, and no
cycle inside a packet without a word. The write queue therefore never fills
and ``r_ready`` is never held low. The following nine cycles of a run with 8
clusters show R beats arriving every cycle while a packet leaves at full
rate (Rd is a read of a word of the packet being streamed, Wr the write of a
completed word).

=====  ========  =========  ===================
Cycle  R beat    RAM port   Flit
=====  ========  =========  ===================
0      2         Rd         tail of packet A
1      3         Wr         head of packet B
2      0         Wr         body
3      1         idle       body
4      2         Wr         body
5      3         Rd         body
6      0         Wr         body
7      1         idle       body
8      2         Wr         body
=====  ========  =========  ===================

The write of cycle 1 had waited one cycle behind the read of cycle 0. A slot
counts as ready only after its second word has been written, so a read of a
taken packet always finds its data in the RAM.

5.3 Slots and refill
--------------------

A slot is free, reading, ready (on its cluster's list) or taken. A data read
takes the lowest free slot, which is reserved at the load of the AR register
and joins the end of the cluster's list in the next cycle. The AR register
holds one read, so loads are at least two cycles apart and the lists and
refill levels are current at every load. The take of a packet moves the
list's head slot to the stream, and the slot is freed when its last word has
been read. A cluster's list holds its slots reading or
ready, that is its packets being fetched or landed. A free slot goes to a
cluster whose job has reads left by the first of the following levels that
has a request.

=====  ====================================================================
Level  Clusters served
=====  ====================================================================
1      Lists below 4 slots (and descriptor reads), by round robin
2      Lists below 16 slots, the cluster of largest need first
=====  ====================================================================

Each cluster has a refill target of 4 slots for each unit of its weight,
at most 16, taken from ``cl_weight_i``. Its need is its target plus the
room left below the cap of 16, that is ``target + 16 - list``, and is zero
at the cap. The needs are registered per cluster from the list counts, the
slot joining and the slot allocated in the same cycle, so they hold every
allocation already made. A comparison tree over the clusters with reads
left picks the largest need, the lower index on a tie.

The lists therefore settle where their shortfalls against their targets
are equal, and a freed slot goes back to the cluster that falls furthest
below its target, whichever cluster took the packet. With clusters of
weights 1 to 4 the 32 slots split as about 4, 5, 9 and 13, and a cluster
holds about as many slots as it takes packets in a round plus the refill
time. A refill takes about 120 cycles from the take to the last word
written at a read latency of 100 cycles. With fewer clusters admitted the
lists grow to the cap, so a lone cluster holds 16 slots and can keep the 16
reads in flight that cover the link. A weight written while jobs run moves
the targets from the second cycle after the write.

A job's ready slots are freed at its end event and at its first data or log
error. Its slots still reading are marked and freed when their last word
arrives, without joining a list.

6. Packet output
================

A take is of the packet that the ring offered in the cycle before. The
scheduler never takes from one cluster in two consecutive cycles, so the
ring's packet and the list's head slot in the cycle of the take are those
of the offer, even where the offer has just been withdrawn after an error.
A take pushes the packet's head and slice count into a packet queue and, for
a ``SCAN_DATA``, its slot into a read queue. Both hold two entries. The
packet's head comes from the ring engine. ``SCAN_SETUP`` carries the
descriptor's ``setup`` word, length 1 and answers 1, and every ``SCAN_DATA``
carries zero fields, length ``slices + 1`` and the answer count of section
3.4. Every head carries ``dst`` the cluster's endpoint, ``src``
(0,0,``EP_CTRL``), the ring index as tag and ``la_port`` zero.

The flit register loads the next packet's head when it is empty or its tail
is taken, and then the packet's slices from the word FIFO, one a cycle. A
taken packet's head is therefore shown in the second cycle after the take,
or in the cycle after the previous tail is taken if the take came earlier.
Packets leave back to back, and a packet never waits for a word once its
head has been shown. The scheduler keeps at most two taken packets that are
not fully streamed, and both queues assert that.

7. Job events and the log
=========================

Events are registered first and decoded in the next cycle. ``event_ready_o``
is high in every cycle outside reset, so one event is taken every cycle. An
end event withdraws the cluster's ``job_valid_o`` and ``pkt_valid_o`` from
the cycle after its take and moves the ring engine to ENDING.

A ``SCAN_RESULT`` counts a result, and a failing one counts a failing
pattern and takes the next sequence number. Its record is queued with the
address ``LOG_BASE + 16 * LOG_TAIL`` and the tail advances at once, unless
the log ring is full or the record buffer holds 8 records. Such a record is
dropped and counted in ``LOG_DROPPED``, and its sequence number is not used
again. Word 2 of the record is the ``addr`` field (word 0) of the job's
descriptor. Each cluster counts its records that are queued or written and
not yet answered, and its job leaves ENDING only when that count is zero.

8. Writes
=========

The AW and W registers are loaded together, only when both are empty and the
write tracker has room, and each valid stays up until its own handshake. A
log record (one beat, strobe 0xFFFF) and a status write (one beat at
``descriptor + 16``, words 4 and 5 in the low 64 bits, strobe 0x00FF) take
turns when both wait. Status requests of the rings are chosen by round
robin. The tracker entry of a write names the cluster and the kind, and its
response is routed to the log counts or to the ring. ``b_ready`` is high
outside reset.

9. Registers
============

The register window follows the Interface Specification, section 14.7. The
answer to each access follows the rules below.

* An address that is not in the map, not word aligned, or a ring entry of a
  cluster at or above ``Clusters`` answers with ``error`` and changes
  nothing.
* A write from a host that does not own the lock answers with ``error`` and
  changes nothing.
* A refused write answers with ``error`` and changes nothing. ``RING_BASE``
  and ``RING_SIZE`` are refused while the ring is enabled or a job of it is
  in progress (``RING_CTRL[10]``), also after a disable, because the job's
  status write and head advance use them.
* A write to a read-only register is ignored without error, and a read of
  ``PDMA_CTRL`` returns zero. Bits of a written word outside the register's
  fields are ignored.

``PDMA_COUNTS[7:0]`` counts each error response, one for every R beat and
every B response that carries SLVERR or DECERR. The counts of
``PDMA_COUNTS`` saturate. ``PDMA_CTRL[0]`` clears them and ``LOG_DROPPED``,
and sets the largest read count to the current one. ``PDMA_JOBS`` counts
every job that reached the status write, malformed ones included.

Interrupt bit 4 pulses when a job whose descriptor asks for it ends with a
status other than ERROR, and bit 5 when a job ends ERROR or its status write
fails. The pulses are registered, two cycles after the status write's
response.

10. Reset
=========

``rst_ni`` clears every ring to disabled with base 0, size 2, head and tail
0, every job, slot and count, the log registers and the sequence number.
Every AXI valid and ready output is low from the assertion of ``rst_ni`` and
in the first cycle after its release. The memory side must be reset with
the fabric, so no response of a transfer issued before the reset arrives
after it. The staging RAM and the data registers of the FIFOs keep their
contents, which are never read before they are written again.

11. Assertions
==============

The concurrent assertions of the unit are listed below. They are written
with the project's assertion macros and run in every simulation.

=====================  =====================================================================
Module                 Properties
=====================  =====================================================================
``hw_pdma``            Takes only of a packet offered in the cycle before by a cluster of
                       the build, takes of one cluster at least two cycles apart, at most two
                       taken packets not fully streamed, admissions only of offered jobs,
                       AXI and scheduler outputs known
``hw_pdma_regs``       One register selected, writes by the owner, requests in the window,
                       one job end a cycle, log head inside the ring, answer known
``hw_pdma_ring``       Admission only when ready, job offer held with its cost until the
                       admission or the end, offer withdrawn at the end, end only of a
                       ready or running job, takes only of a packet offered in the cycle
                       before and only while running, no take in or after the cycle of a
                       stop, one stop a job, stop never with an offered packet, no packet
                       offer or read request after a data or log error, answers only of a
                       running job, reads and takes within the job, head and tail inside the
                       ring, size in range, base and size written only when idle, descriptor
                       address current, answer position inside the window, the last packet
                       ending window ``N`` after window 0, no count above the bound
``hw_pdma_read``       AR valid held and stable until ready, at most 16 reads outstanding,
                       tracker equal to the reads outstanding plus the AR register, R only
                       with a read outstanding, last flag on the expected beat, a descriptor
                       read of one beat, ID zero, one grant, data read only with a free
                       slot and below the cap of 16, level 1 served first, a level 2
                       read only for a requesting cluster chosen in the cycle before,
                       nothing issued or accepted in reset
``hw_pdma_slots``      Slots conserved (free, listed, joining, taken or discarded),
                       allocation of a free slot, allocations at least two cycles apart, a
                       joining slot reading and not discarded, completion of a reading slot,
                       take of the cluster's ready head slot, release of a taken slot, no
                       allocation or take of a cluster that discards, ready slots within the
                       list, list within the cap of 16, no need at the cap, free flag
                       exact
``hw_pdma_stage``      Flit valid held and stable until ready, whole packets, room in both
                       take queues, the word FIFO and the write queue, one RAM access a cycle,
                       beats in order, no bubble inside a packet
``hw_pdma_log``        Event valid held and stable until ready, events of clusters of the
                       build, answers only of running jobs, one decoded event a cycle, buffer
                       room for every queued record, answers only of pending records, tail
                       inside the ring, one sequence number for each failing result and
                       carried by its record, a drop counted
``hw_pdma_write``      AW and W valids held and stable until ready and raised together, at
                       most 4 writes, B only with a write in flight, ID zero, one grant
=====================  =====================================================================

12. Verification status
=======================

The unit was linted alone with Verilator (``-Wall``) and slang for the
small and the large build, and the whole design passed the project's lint
and synthesis lint targets for both builds.

Synthesized alone at the slow ASAP7 corner with 700 ps input and output
delays, by the synthesis step of ``make pnr`` run for this unit only, the
unit met the 2.78 ns clock in both builds. The figures are given in the
next table.

==================================  ================  ================
Figure                              Large build       Small build
==================================  ================  ================
Cells                               48,231            23,428
Registers                           10,329            5,600
Worst setup slack                   371 ps            432 ps
==================================  ================  ================

The answer position of section 3.4 added 25 registers to each ring engine.
Before it, the same step gave 46,812 and 22,896 cells, 9,929 and 5,500
registers, and 427 ps and 523 ps. With it, the worst path of both builds
runs from the read pointer of the write queue in ``hw_pdma_stage`` through a
slot's completion to the ready counts of ``hw_pdma_slots``, logic that the
change does not touch, and the position registers keep at least 1,005 ps.
That path had 779 ps in the large build before. The reason for the
difference was not found.

Before the answer position, the longest path of the large build ran from
``take_cluster_i`` through the take to the head registers of the slot lists
(``list_head_q``), and it now has 438 ps. Paths from a ring's state through
the read request, the refill levels and the arbiters end at the AR register
(570 ps, 461 ps before) and the joining slot's registers (847 ps, 543 ps
before), and no longer reach the lists. The descriptor check's partial
products have 567 ps (574 ps before). Before the slot's join
was moved to the cycle after the load and the multiply was split, the same
step gave 148 ps in the large build, from a ring's state to the list counts
and the links (``next_q``, 157 ps), and 203 ps for the multiply.

A unit smoke test, kept outside the project's test list, ran in both
simulators for both builds on seeds 1 to 4 while every cluster was held at 4
slots, before the refill levels of section 5.3, and has not been repeated
since. It ran from a random initial state in
the team's simulator, and passed. It drives a simple AXI memory with
100-cycle read latency and a scheduler stand-in, and checks every flit
against the memory, the head timing after each take, the end status of
every job in its descriptor, the log records by their sequence numbers with
``LOG_TAIL`` and ``LOG_DROPPED``, the interrupt pulses, AXI handshakes and
limits, one-beat descriptor reads, ``r_ready`` and ``event_ready_o`` high
whenever a beat or an event is offered, no descriptor read of a ring before
its last status write is answered, and a set of refused register writes. It
covers descriptors with chain lengths of 1 to 64, a malformed descriptor,
error responses on a descriptor read, a data read, a log write and a status
write, a fenced job with reads in flight, a job above the budget, a job with
a missing result, a ``COMPL`` ERROR as a job's first answer and later in a
job, a ``COMPL`` ERROR before a FENCED end, ``COMPL`` answers of other
status, ``RING_BASE`` and ``RING_SIZE`` writes during a job of a disabled
ring, and ring restarts. In the large build 11 to 14 of 160 log records
were dropped with the record buffer full. With 8 clusters streaming under a
weighted round robin of weights 1 to 4, the link carried a flit in every one
of 30,000 cycles and every cluster had a packet ready at each of its turns,
at read latencies of 100 and 130 cycles. At 160 cycles the 16 reads in
flight no longer cover the link (0.87 flits a cycle). Reads in flight
reached 16.

The unit testbench (Pattern DMA unit testbench) passed all 22 of its tests
in both simulators. In ``pdma_staging`` every one of the 225 takes in the
measuring window of the small build, and of the 424 in the large build,
found the cluster's next packet ready, and the link carried a flit in every
cycle. The top-level job tests (``job_`` rows) passed all 27 in the team's
simulator. They were not run in Verilator after the slot join change.

With the exact answer counts of section 3.4 the unit testbench has 24 tests,
``pdma_answers`` and its large build being new. All 24 passed in both
simulators (``make test`` and ``make test-verilator`` with ``ONLY='^pdma_'``),
and the 27 top-level job tests of the small build passed in Verilator
(``make test`` with ``ONLY='^job_(?!.*large)'``). The large-build job tests
were not run again. The DMA's proofs (section 13) do not include the ring
engine, so none of them reads ``pkt_info_o``, and none was run again.

The weighted sharing test ``share_fair`` (large build, 8 clusters at weights
1 to 4, 200,000 cycles) was run in the team's simulator. Every cluster got
its weighted share within 0.1%, and reads in flight reached 16. The test
fails on the SCAN payload rate, 0.539 flits a cycle against 8/9. In each of
the 78,789 idle link cycles the unit's flit output was valid and held by the
scheduler, so the shortfall lies beyond the unit.

With the registered take of Interface Specification, section 14.8, the 23
``pdma_`` rows of ``make test``, ``pdma_take_at_error`` among them, passed in
the team's simulator and in Verilator. In ``pdma_take_at_error`` exactly one
take arrived after its offer had been withdrawn for the error, its packet
was streamed whole and ``job_stop_o`` followed it. The same test failed on
copies of the unit that freed the slots or raised the stop in the cycle
after the error. The task ``slots`` of section 13 passed to its depth of 11
cycles on this RTL, and synthesis was not run on it.

13. Formal proofs
=================

The proofs are tasks of ``formal/pdma/pdma.sby``, run by ``make formal``.
Each harness has 2 clusters and keeps the package's 32 staging slots and 16
reads in flight. It is reset in its first cycle and free at every port after
that, except for the rules given below. The tasks are listed in the next
table, and their results and times are given in the Verification Plan
(section 5.3).

=========  ==============================  ===============================================
Task       Modules                         Properties
=========  ==============================  ===============================================
``reads``  ``hw_pdma_read``                At most 16 reads in flight, and
                                           ``PDMA_STATUS[4:0]`` counts them
``slots``  ``hw_pdma_read``,               A slot is allocated only when free, and every
           ``hw_pdma_slots``,              completion, take and release finds its slot
           ``hw_pdma_stage``               reading, ready or taken
``log``    ``hw_pdma_log``                 Log records leave in sequence order, each once,
                                           and a record not queued is counted as a drop
=========  ==============================  ===============================================

In ``slots`` the three modules are joined as in ``hw_pdma``. The memory
answers with ID 0 and sends a beat only while a read is outstanding. The
rings and the scheduler are free within these rules:

* A ring that discards is granted no data read and has no take in that
  cycle.
* A data take is of a cluster of the build with a ready packet.
* Every take finds room in the stage's take queues, and every word finds
  room in the write queue. Simulation checks both (``StageTakeRoom_A``,
  ``StageReadRoom_A``, ``StageWriteRoom_A``), and they rest on the
  scheduler's limit of two taken packets and the access schedule of
  section 5.2, which the harness does not hold.

The properties of ``slots`` are ``SlotsAllocFree_A``,
``SlotsAllocApart_A``, ``SlotsJoinReading_A``, ``SlotsCompleteReading_A``,
``SlotsTakeReady_A`` and ``SlotsReleaseTaken_A`` of ``hw_pdma_slots``,
restated in the harness. The harness also states the invariants on which an
induction would rest. A reading slot is named by
exactly one read in the tracker or one last word in the write queue, a
taken slot by exactly one entry of the stage's read queue, and no other
slot by either. A ready slot, or a reading one that is not discarded and
not joining its list in that cycle, lies on its cluster's list. Each listed
slot has a place, the
sequence number that it took on joining the list less that of the list
head. Places are distinct within a list and below its count, ready slots
take the first places, ``next_q`` leads to the following place, the head
holds place 0 and the tail the last one, and the pending reads of a cluster
are in the order of their places, the oldest at the first place after the
ready slots.

The task is bounded. Induction over one step with these invariants did not
finish, so ``slots`` checks the properties and the invariants to a depth of
11 cycles from reset. By the latencies of the read and the stage, that is
just enough for the first slot to be allocated, completed, taken and
released, so no slot is used twice and no list holds more than a few slots
within the bound.
``SlotsConserved_A`` (the slots in use equal the listed, taken and
discarded ones by count) is not in the harness, because with the count of
listed slots as an invariant the induction step did not finish either.
Simulation checks it and every other assertion of ``hw_pdma_slots``.
