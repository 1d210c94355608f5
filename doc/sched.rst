=========================
hw_sched test scheduler
=========================

1. Design
=========

hw_sched is the controller side of the test scheduler. It sends the hosts'
staged packets and the pattern DMA's job packets to the clusters over the
controller's injection link, admits test jobs under the shift-power budget,
shares the link between the clusters and the hosts by weighted deficit round
robin, and runs the fence, drain and timeout state machine of every cluster.
It keeps the end-to-end credits, reservations and outstanding commands of
every cluster, consumes every inbound CTRL message, and fills two queues
with the answers: the completion queue that the hosts read and the job event
queue that the DMA takes.

Every cycle each class of the round robin (one per cluster and one for the
hosts) shows from flops whether its next packet can be sent. The round robin
makes at most one decision a cycle. It either chooses a packet of the class
it is visiting, places a run of idle slots for a fenced cluster, places one
idle slot for a class whose packet waits for a credit, answer allowance or
answer room, or moves to the next class that has something to do. A choice
takes the credit and the reservation in the same cycle, so the next cycle's
eligibility already sees them. The take of a job packet leaves for the DMA from a flop in
the next cycle, and the cluster's class waits for that cycle (section 7.1).
Chosen SCAN packets and idle
slot runs wait in a two-entry queue in front of the streamer, which launches
one SCAN packet at the start of each slot of ``SLOT_CTRL`` cycles. Chosen
CTRL packets take no slot and pass on a lane of their own.

Inbound messages are reassembled in one register stage and decoded into a
message that reaches every cluster's state and both queues in the next
cycle. A ``SCAN_RESULT`` that carries a SCAN credit is passed on as its
answer and, one cycle later, as the credit, and no inbound flit is taken in
the cycle in which the answer is passed on (section 8.1). Credits are added,
reservations are charged or given back, progress timers are restarted, and
every answer is queued in the queue of the packet that it is charged to.

The unit is split into the modules listed below.

=======================  ===================================================================
Module                   Contents
=======================  ===================================================================
``hw_sched``             Unit top, host turn, class vectors, choice, interrupt events
``hw_sched_regs``        Register decode, timeouts, budget and weights, with the answer
                         register and write permission in ``hw_reg_answer``
``hw_sched_host``        Staging, commit check and pending packet of one host
``hw_sched_cluster``     Credits, outstanding commands, uncredited SCAN packets, answer
                         allowance, host and job candidates of one cluster
``hw_sched_fence``       Fence state, progress timers and job timer of one cluster
``hw_sched_job``         Job state of every cluster, admission, admitted cost, end events
``hw_sched_age``         Age matrix, used for the ready jobs and for the end events
``hw_sched_drr``         Deficit round robin over the classes
``hw_sched_pace``        Slot timer: slot length, slot starts, slip and held slot counts
``hw_sched_stream``      SCAN queue, CTRL lane, DMA flit buffer and registered output flits
``hw_sched_sink``        Inbound CTRL reassembly and message decode
``hw_sched_cq``          Completion queue (``hw_fifo``), its reservation count and the
                         clusters' report entries and credits
``hw_sched_jq``          Job event queue and its reservation count
``hw_sched_pkg``         Sizes, choice, status and register formats
=======================  ===================================================================

2. Ports
========

The ports of hw_sched are listed below. All are synchronous to ``clk_i``.
``MeshX`` and ``MeshY`` take the build's values, and ``Clusters`` (``C``) is
their product. The DMA ports follow Interface Specification, section 14.8.

===================  ====  =================================  =================================================
Port                 Dir   Type                               Description
===================  ====  =================================  =================================================
``clk_i``            in    logic                              Fabric clock, 360 MHz
``rst_ni``           in    logic                              Reset, asynchronous assert, synchronized release
``reg_req_i``        in    ``reg_req_t``                      Register request for the window 0x100 to 0x4FF
``reg_rsp_o``        out   ``reg_rsp_t``                      Answer in the cycle after the request, from a flop
``lock_owner_i``     in    ``host_e``                         Current lock owner
``tx_valid_o``       out   logic [3:0]                        Packet stream to the controller NI, per VNET
``tx_ready_i``       in    logic [3:0]                        NI takes the flit
``tx_flit_o``        out   ``pkt_flit_t`` [3:0]               Flit, from a flop
``rx_valid_i``       in    logic [3:0]                        Inbound stream from the controller NI
``rx_ready_o``       out   logic [3:0]                        CTRL high from the first cycle after reset,
                                                              low for one cycle after a result that
                                                              carries a credit (section 8.1)
``rx_flit_i``        in    ``pkt_flit_t`` [3:0]               Inbound flit
``pwr_ok_i``         in    logic [C-1:0]                      Synchronized cluster power good
``chain_loaded_i``   in    logic [C-1:0]                      Repair chain of each cluster loaded (from the LRCs)
``fence_o``          out   logic [C-1:0]                      Fence to the cluster NIs, high in DRAINING and
                                                              FENCED, from the state flops
``report_credit_o``  out   logic [C-1:0]                      Report credit to each LRC, a one-cycle pulse
                                                              from a flop (section 8.3)
``job_valid_i``      in    logic [C-1:0]                      Job offered by the DMA
``job_cost_i``       in    logic [C-1:0][11:0]                Its shift-power cost
``job_admit_o``      out   logic [C-1:0]                      One-cycle admission pulse, from a flop
``job_stop_i``       in    logic [C-1:0]                      No further packet of the job
``pkt_valid_i``      in    logic [C-1:0]                      Next packet of the admitted job ready
``pkt_info_i``       in    ``pdma_pkt_t`` [C-1:0]             Its length, answers and last flag
``take_valid_o``     out   logic                              Take the packet offered in the cycle before, from
                                                                 a flop
``take_cluster_o``   out   logic [3:0]                        Cluster of the take, from a flop
``dma_valid_i``      in    logic                              Flit of a taken packet
``dma_ready_o``      out   logic                              Flit taken, from the buffer's fill level
``dma_flit_i``       in    ``pkt_flit_t``                     Flit, packets whole in take order
``event_valid_o``    out   logic                              Job event waiting, from the queue count
``event_ready_i``    in    logic                              DMA takes the job event
``event_o``          out   ``job_event_t``                    Oldest job event
``irq_event_o``      out   logic [7:0]                        Bit 0 level, bits 1 and 3 pulses (section 3.3)
===================  ====  =================================  =================================================

Only the CTRL and SCAN entries of ``tx_valid_o`` are ever set, and both
can hand over a flit in the same cycle. Only
``rx_ready_o[VNET_CTRL]`` is set, because no other virtual network carries
traffic to the controller. While ``rst_ni`` is low no transfer is accepted
on any port, and every valid and ready output is low.

3. Registers
============

3.1 Register map
----------------

The registers of the scheduler window are listed below. The fields of the
job, sharing and fence registers are those of Interface Specification,
section 10.6, and are not repeated here. Reads are allowed to both hosts.
``INJ_DATA`` and ``INJ_STATUS`` show the staging and state of the host that
reads them. Every write other than ``INJ_COMMIT`` takes effect only when it
comes from the lock owner.

==========  ======================  ====  ===============================================================
Address     Name                    Type  Contents
==========  ======================  ====  ===============================================================
0x100       ``SCHED_STATUS``        RO    [5:0] completion entries reserved, [15:8] messages queued
                                          without a reservation, [23:16] messages dropped (both
                                          saturate at 255, section 8.3)
0x104       ``PROGRESS_TIMEOUT``    RW    [15:0] progress timeout in cycles, reset 1,024
0x108       ``POWER_BUDGET``        RW    [11:0] shift-power budget, reset 4,095
0x10C       ``HOST_WEIGHT``         RW    [3:0] weight of the host class, reset 1
0x110       ``JOB_TIMEOUT``         RW    [31:0] job timeout in cycles, 0 disables, reset 0
0x114       ``JOB_STATUS``          RO    Admitted cost, jobs admitted and jobs ready
0x118       ``FENCE_STATUS``        RO    Clusters FENCED and DRAINING
0x11C       ``SLOT_CTRL``           RW    [3:0] SCAN slot length ``S`` in cycles, 9 to 15, reset 13
                                          (section 11.4)
0x120       ``SLOT_STATUS``         RO    [15:0] launches that slipped (saturates at 65,535), [19:16]
                                          length of the last slot started
0x124       ``SLOT_IDLE``           RO    [15:0] held slots placed (saturates at 65,535, section 6.4)
0x200+4i    ``INJ_DATA[i]``         RW    Staged word ``i`` of 18 of the reading or writing host, reset 0
0x280       ``INJ_COMMIT``          WO    [3:0] length in flits, [6:5] VNET
0x284       ``INJ_STATUS``          RO    [0] pending, [1] error, [15:8] packets injected (wraps)
0x300       ``CQ_STATUS``           RO    [5:0] entries in the completion queue
0x304       ``CQ_FIELDS``           RO    Oldest entry: head fields (read data for ``RD_DATA``)
0x308       ``CQ_INFO``             RO    Oldest entry: [4:0] type, [15:8] tag, [27:24] cluster
0x30C       ``CQ_DATA``             RO    Oldest entry: tail bits [31:0] of a two-flit message, else 0
0x310       ``CQ_POP``              WO    Any write by the lock owner removes the oldest entry
0x400+4c    ``CL_STATUS[c]``        RO    [0] pwr_ok, [1] FENCED, [4:2] CTRL credits, [7:5] SCAN credits,
                                          [11:8] units with a command outstanding, bit ``unit_e``,
                                          [12] the cluster's repair chain is loaded
0x480+4c    ``CL_WEIGHT[c]``        RW    [3:0] weight of cluster ``c``, reset 1
0x4C0+4c    ``CL_CTRL[c]``          RW    Write: release and fence. Read: fence state, causes, units
                                          whose timer expired, job state
==========  ======================  ====  ===============================================================

3.2 Answers
-----------

The answer to each access follows the rules below.

* An address that is not in the map, not word aligned, or a per-cluster
  index at or above ``Clusters`` answers with ``error`` and changes nothing.
* A write from a host that does not own the lock answers with ``error`` and
  changes nothing.
* A write of a refused value answers with ``error`` and changes nothing.
  The refused values are a ``PROGRESS_TIMEOUT`` below 1,024, a weight of 0
  in bits [3:0] of ``HOST_WEIGHT`` or ``CL_WEIGHT``, a slot length below 9
  in bits [3:0] of ``SLOT_CTRL``, and a ``CL_CTRL`` write with both bits set
  or with the release bit to a cluster that is not FENCED.
* An accepted write of ``SLOT_CTRL`` also clears ``SLOT_STATUS[15:0]`` and
  ``SLOT_IDLE[15:0]``.
* A write to a read-only register is ignored without error, and a read of a
  write-only register returns zero.
* Reads of ``CQ_FIELDS``, ``CQ_INFO`` and ``CQ_DATA`` return zero while the
  queue is empty, and ``CQ_POP`` on an empty queue does nothing.
* A refused commit answers with ``error`` (section 4.2).

3.3 Interrupt events
--------------------

Bit 0 of ``irq_event_o`` is high while the completion queue holds an entry.
Bit 1 is high for one cycle in the cycle after one or more clusters become
FENCED. Bit 3 is high for one cycle, in the cycle after a refused commit.
The job interrupts (bits 4 and 5) belong to the DMA, and all other bits are
zero.

4. Host injection
=================

4.1 Staging
-----------

A host writes the head and body payloads into its ``INJ_DATA`` words. Flit
``i`` of the packet has the payload ``{INJ_DATA[2i+1], INJ_DATA[2i]}``. The
head is sent exactly as staged, and the length of the commit alone decides
how many flits are sent. Flit 0 is the head (a head-tail when the length is
1) and the last flit is the tail.

A host's staging is cleared after its commit is accepted and whenever the
lock leaves the host (release or break). The clear takes place in the cycle
after ``lock_owner_i`` changes. No write of the old owner can arrive in that
cycle, because the lock write itself took the register file's only access
slot of the cycle before.

4.2 Commit
----------

A commit is refused when any of the following holds. A refused commit sets
the error bit of ``INJ_STATUS``, pulses interrupt bit 3 and answers with
``error``. An accepted commit clears the error bit.

* The lock owner is another host.
* A packet is already pending for this host.
* The length is 0 or above 9.
* The VNET is neither CTRL nor SCAN.
* The VNET is CTRL and the length is above 2.
* The head's ``dst`` has ``x`` at or above ``MeshX``, ``y`` at or above
  ``MeshY``, or a port other than ``EP_CLUSTER``.

An accepted commit copies the packet into the host's pending slot together
with its cluster, VNET, length, unit and reservation (section 4.3). The
pending bit of ``INJ_STATUS`` stays set until the tail flit has been taken
by the NI, and the count of packets injected is then incremented.

4.3 Units and reservations
--------------------------

The unit and the completion entries that a packet reserves are decided at
commit from the head's ``mtype``, the VNET and the committed length, as
listed below. A CTRL packet of the wrong length is malformed and is answered
by the NI's register unit, so it is charged to REGS whatever its type.

=======  ==================  ========  ========  ===========
VNET     Head type           Length    Unit      Reserved
=======  ==================  ========  ========  ===========
CTRL     ``MBIST_RUN``       1         MBIST     9
CTRL     ``LRC_CMD``         1         LRC       1
CTRL     any other case      any       REGS      1
SCAN     ``SCAN_SETUP``      any       SCAN      1
SCAN     any other type      any       SCAN      8
=======  ==================  ========  ========  ===========

4.4 Host candidate
------------------

A pending packet that has not yet been chosen is eligible when all of the
following hold in the current cycle:

* its cluster holds an end-to-end credit for its VNET,
* its reservation is at most the free count of the completion queue, which
  is 32 less the answer entries queued and the entries reserved,
* for a CTRL packet, no command is outstanding for its unit in that cluster,
* for a SCAN packet, the cluster has no job in the Admitted or Ending state,
* the cluster is not DRAINING.

The host class offers one candidate. When both hosts have an eligible
packet, the host after the one last chosen goes first. When neither has one,
a held SCAN packet (section 6.1) is offered in the same order, and the class
is held.

The candidate is chosen one cycle ahead, so that the round robin sees it
from flops. In every cycle the candidate of that cycle's state is registered
with its descriptor and its eligible or held flag, and the round robin uses
it in the next cycle. A packet committed in cycle ``t`` is therefore offered
from ``t + 2``, and a credit, entry or answer that arrives reaches the
candidate one cycle later than it reaches the cluster's state. Two
conditions can turn false without a host choice and are checked again in
the cycle of use. A candidate whose cluster is DRAINING in that cycle, or a
SCAN candidate whose cluster has a job in the Admitted or Ending state, is
neither eligible nor held. Every other condition of the list above turns
false only through a host choice, except the free count of the completion
queue, which an answer without a reservation lowers only while more than 9
entries are free (section 8.3), so a candidate registered as fitting still
fits.

In the cycle after a host packet is chosen, the registered candidate
predates the choice. The host class has no room in that cycle (section
6.1), so the round robin waits on it for one cycle, and a second host
packet of the same visit is chosen two cycles after the first at the
earliest.

5. Jobs
=======

5.1 Job state
-------------

``hw_sched_job`` keeps the job of each cluster in one of the states NONE,
READY, ADMITTED and ENDING, with its cost. A job offered on ``job_valid_i``
becomes READY in the next cycle, or ends at once if the cluster is not
ACTIVE or the cost is above ``POWER_BUDGET``. After a job ends, the
cluster's ``job_valid_i`` is ignored until the DMA has taken its end event,
so the DMA's next job is seen from the cycle after that take.

An ADMITTED job enters ENDING when its packet with the last flag is taken or
on ``job_stop_i``. An ENDING job of an ACTIVE cluster ends in the first cycle
in which none of its packets is uncredited. Because a packet's credit never
arrives ahead of its answers, every answer has then arrived. A job of a
cluster that is draining stays until the cluster becomes FENCED and then
ends FENCED. A READY job ends FENCED in any cycle in which its cluster is
not ACTIVE, and otherwise ends ERROR with cause OVER_BUDGET in any cycle in
which its cost is above the budget register. The budget only changes by a write, so
this is the check in the cycle after the write.

5.2 Admission
-------------

Ready jobs are ordered by an age matrix (``hw_sched_age``), in which jobs
that become ready in one cycle are ordered by cluster index. The candidates
are the READY jobs of ACTIVE clusters within the budget. The oldest
candidate, leaving out a job admitted in the same cycle, is registered
together with its cost, and in the next cycle it is admitted if it is still
a candidate and the admitted sum plus its cost is at most ``POWER_BUDGET``.
Jobs that become ready later are younger, so the registered job stays the
oldest while it remains a candidate, and the split costs no admission rate.
A job first seen on ``job_valid_i`` in cycle ``t`` is READY from ``t + 1``
and admitted in ``t + 2`` at the earliest, and ``job_admit_o`` pulses in
``t + 3``.

The admitted sum is a register. An admission adds the job's cost, and every
job that ends from ADMITTED or ENDING gives its cost back in the cycle in
which it ends, so a waiting job can be admitted from the next cycle.

5.3 End events
--------------

A job that ends leaves an end event pending with its status and cause:
OK for a normal end (the DMA decides between OK and FAIL), FENCED, or ERROR
with cause OVER_BUDGET. A pending end event is queued in the next cycle at
the earliest, one a cycle, in the order in which the jobs ended and, for
jobs that ended in one cycle, by cluster index. A second age matrix keeps
this order. An end event has type ``MSG_NONE``, tag 0 and fields 0, and
an answer event has status OK and cause NONE. The job event queue has an
entry for the end event of every cluster, so an end event never waits for
room.

6. Weighted sharing
===================

6.1 Classes
-----------

``hw_sched_drr`` serves ``Clusters + 1`` classes, the clusters in index
order and the host class last. Each class presents the following signals,
all computed from flops of the scheduler or of the DMA.

=============  ==========================================================================
Signal         Cluster class / host class
=============  ==========================================================================
eligible       ACTIVE, job ADMITTED, ``pkt_valid``, a SCAN credit, the allowance for the
               packet (section 6.8), answer room for it (section 6.7), and no host
               SCAN packet of the cluster uncredited / an eligible host candidate
               (section 4.4)
held           ACTIVE, job ADMITTED and ``pkt_valid``, but no SCAN credit, too little
               allowance or no answer room for the packet, or a host SCAN packet of
               the cluster uncredited / a held host candidate (section 4.4)
backlogged     Job ADMITTED, that is its last packet not yet taken / a host packet
               pending and not chosen
idle           Cluster DRAINING or FENCED / never
length         ``pkt_info.len`` / length of the host candidate
weight         ``CL_WEIGHT`` / ``HOST_WEIGHT``
room           A free entry in the SCAN queue / a free entry in the SCAN queue for a
               SCAN candidate, an empty CTRL lane for a CTRL candidate, none in the
               cycle after a host choice
=============  ==========================================================================

A host SCAN packet is held when it is pending and not chosen, its cluster
is not DRAINING and has no job in the Admitted or Ending state, and its
cluster has no SCAN credit or the completion queue has fewer free entries
than the packet reserves. A host CTRL packet is never held. It takes no
slot, so an idle slot in its place would lengthen the round, and a host
class whose only waiting packet is a CTRL packet is passed as before.
A class with no packet ready (no admitted job, or a job whose next packet
has not landed in the DMA) is neither eligible nor held and is passed.

The condition on host SCAN packets keeps the window of uncredited SCAN
packets of a cluster all host packets or all job packets. Answers are
charged to the oldest uncredited packet with entries left, so a job answer
that overtook the credit of an earlier host packet would otherwise be
charged to the host packet and queued for the hosts.

6.2 Round robin
---------------

The position of the round robin is a one-hot register with a flag that
tells whether the class's quantum has been added. The quantum of a class is
9 flits for each unit of weight. The decision of a cycle is one of the
following.

* Serve: the class at the position is eligible, its deficit is at least
  its packet's length, and it has room. The packet is chosen and its length
  subtracted from the deficit. The position stays.
* Idle: the class at the position was idle when the position arrived at
  it, is still idle, and the SCAN queue has a free entry. An idle slot run
  is placed (section 6.4).
* Held slot: the class at the position is held, its deficit is at least 9
  flits, it has room, the SCAN queue is empty, no head waits in the SCAN
  lane's output register, and the next slot starts within the held lead of
  the class. One idle slot is placed (section 6.4) and 9 flits are
  subtracted from the deficit. The position stays.
* Wait: the class could be served, placed or given a held slot but has no
  room, or it is held with a deficit of at least 9 flits while the SCAN
  queue is not empty, a head waits in the output register or the next slot
  starts later than the held lead. A cluster whose packet was chosen in the
  cycle before also waits, whatever its offer shows, because the DMA has not
  yet seen the take (section 7.1). It is not held in that cycle.
* Move: the position has no quantum added, or its class can no longer be
  served or held. A class that becomes idle while it is at the position can
  no longer be served, so it is left by a move and places its run at the
  next arrival. A held class whose deficit is below 9 flits is left. The
  next class in index order, wrapping, that is eligible, held or idle
  becomes the position, with its quantum added. The class left keeps its
  deficit when it is backlogged and loses it otherwise. Every class passed
  on the way gets its quantum when backlogged and loses its deficit
  otherwise. When no class is eligible, held or idle, the position stays
  and nothing changes.

A held class keeps its turn. Each slot that it cannot fill becomes an idle
slot charged to its deficit as a 9-flit packet would be, so a turn of weight
``w`` takes ``w`` slots whether the class is held or not. With the 9-flit
charge this holds also when the packet that waits is a 1-flit
``SCAN_SETUP``. A class that becomes eligible while it waits is served, and
one that becomes neither eligible nor held is left.

A held slot gives up only the next slot to start, and it is placed no
earlier than the last cycle in which a packet of the class, chosen in that
cycle, would still take that slot. A credit or answer entry that makes the
class eligible before then lets its packet be chosen instead, in time for
the slot. The held lead is the number of cycles from that last cycle to
the first cycle of the slot. It follows from the time at which the head of
a chosen packet reaches the SCAN lane's output register, which must be
before the slot's first cycle (section 6.3), as listed below for a packet
chosen in cycle ``t``.

=======  ====  ============================================================
Class    Lead  Head of a packet chosen in cycle ``t``
=======  ====  ============================================================
Cluster  4     Take in ``t + 1``, head from the DMA by ``t + 3`` (Interface
               Specification, section 14.8) and loaded straight from it,
               in the register from ``t + 4``
Host     2     Queue entry from ``t + 1``, head loaded from the pending
               payload, in the register from ``t + 2``
=======  ====  ============================================================

A held slot decided in cycle ``t`` is a SCAN queue entry from ``t + 1``.
Since the queue was empty, it is the oldest entry in the first cycle of the
next slot, which starts 1 to 4 cycles later. ``hw_sched_pace`` counts the
cycles to that start from the length of the slot in progress, which a write
of ``SLOT_CTRL`` does not change (section 6.3), so the lead holds for every
``S`` from 9 to 15 and across a rewrite. The first cycle of a slot is never
within the lead, because ``S`` is at least 9. A head that waits in the
output register belongs to a 1-flit packet that has already left the queue
and takes the next slot, so no held slot is placed until that head has been
handed. A class that is still held in the first cycle of the lead gives
up the slot, and a packet chosen for it afterwards takes a later slot.

The search is one find-first over the classes above the position and one
over those at or below it, each built from parallel OR trees. A class that
is backlogged but is passed or left keeps at most 8 flits of its deficit
when its next quantum is added, so no deficit exceeds
its quantum plus 8 flits (143 flits at weight 15). Because every move costs
a cycle, a visit of a class that sends one 9-flit packet costs at most
three decisions. A slot lasts at least 9 cycles, so the SCAN queue is
refilled long before its next entry is due.

6.3 Slot grid
-------------

SCAN packets are launched on a grid of slots. A slot lasts ``S`` cycles,
where ``S`` is ``SLOT_CTRL[3:0]``, and carries at most one SCAN packet, of
a job or of a host, of any length from 1 to 9 flits. A packet is launched in
the cycle in which the streamer hands its head to the controller NI, which
is the cycle in which ``tx_valid_o[VNET_SCAN]`` and ``tx_ready_i[VNET_SCAN]``
are both high with a head flit. The grid is kept at this hand-over and not
at the injection link. The NI passes each packet on after a delay that
varies with the credits of the first hop, but it cannot send faster or
slower than the hand-over for long, because a mesh that falls behind the
grid fills the NI's two SCAN packet buffers and the next launch slips.

``hw_sched_pace`` counts the cycles of the slot in progress. The first cycle
after reset starts a slot, and each slot starts ``S`` cycles after the one
before it unless a launch slips. The first cycle of a slot is taken as
listed below. A packet takes the slot only if its head is in the SCAN
lane's output register at the start of that cycle, that is, if the head was
loaded in the cycle before (section 7.2).

=============================  =======================================================
State in the first cycle       Slot
=============================  =======================================================
Head in the output register    Launched. The head is offered in this cycle and the
                               other flits follow, one in each cycle in which the NI
                               takes one.
Idle slot run oldest entry     Idle. No head is offered on the SCAN stream, and the
                               run has one slot fewer to go.
Any other                      Empty. A packet whose head is not yet in the register
                               waits for the next slot.
=============================  =======================================================

A slot takes the length that ``SLOT_CTRL`` holds in its first cycle. A write
takes effect at the end of the cycle of the request, so the slot in
progress keeps its length and every slot that starts later has the new one.
A rewrite therefore never shortens or stretches a slot that has started,
and the grid goes on from the end of that slot. ``SLOT_STATUS[19:16]``
shows the length of the last slot started.

A launch slips when the head offered in a slot's first cycle is not handed
in that cycle, because the NI's SCAN packet buffer in turn still holds a
packet (section 7.3). The slot then starts in the cycle in which the head
is handed, and later slots are placed ``S`` cycles apart from there, so the
grid moves later by the cycles waited. Idle and empty slots never slip. A
packet taken into an empty queue shortly before a slot starts, or whose
head or previous tail comes late from the DMA, leaves that slot empty and
takes a later one, and this is not a slip. A DMA that keeps to the timing
of Interface Specification, section 14.8 has the head of a packet chosen 4
or more cycles before a slot starts in the register in time. Each slipped launch adds one to ``SLOT_STATUS[15:0]`` in the
cycle in which its head is handed, whatever the number of cycles waited.
The count saturates at 65,535 and is cleared by reset and by an accepted
write of ``SLOT_CTRL``. A slip counted in the cycle of that write is added
after the clear, so the count then reads 1.

6.4 Idle slot runs
------------------

When the position arrives at a cluster that is DRAINING or FENCED, the next
decision places an idle slot run in the SCAN queue, as soon as the queue
has a free entry, and the cluster loses its deficit. The round robin then
moves on. The run has ``w`` slots, where ``w`` is the cluster's
``CL_WEIGHT`` at that arrival. This is the number of 9-flit packets that
its quantum of ``9w`` flits holds, and the number of slots that the cluster
filled in each turn while it was backlogged, because the at most 8 flits of
deficit that it kept never pay for another such packet. A weight written
while a run waits or runs changes only the next run.

A run takes the next ``w`` slots whose first cycle finds it the oldest SCAN
entry, and it leaves the queue in the first cycle of its last slot. Nothing
is launched in its slots. Packets that the NI or the mesh still holds do not
shorten a run, and slips of other launches do not lengthen it. A run takes
no credit, reservation or DMA packet, and it neither starts nor restarts a
progress timer.

The fence state machine (section 9.1) decides only where runs are placed.
Every arrival at a cluster that is not ACTIVE in the cycle of the decision
places one run. A cluster that becomes DRAINING therefore places its first
run at the next arrival of the round robin, and the packets chosen for it
before that cycle are launched in their slots and sent whole. A cluster that
becomes ACTIVE again is served from its next arrival, and a run already
placed for it is completed.

A held slot (section 6.2) is a run of one slot in the SCAN queue and follows
the rules above. Because it is placed within the held lead into an empty
queue, it takes exactly the next slot to start. It costs its class 9 flits
of deficit and nothing else. Held slots are counted in ``SLOT_IDLE[15:0]``,
which is incremented in the cycle after the decision that places each one.
Runs of idle clusters are not counted. The count saturates at 65,535 and is
cleared by reset and by an accepted write of ``SLOT_CTRL``. A held slot
placed in the cycle of that write is counted after the clear.

6.5 Host and CTRL packets
-------------------------

The host class takes its turn in the round like a cluster, with the quantum
of ``HOST_WEIGHT``. A host SCAN packet takes one slot, like a job packet.
Its held slots are placed within the host lead of 2 cycles (section 6.2),
because a host packet's head needs no DMA and is in the output register in
the second cycle after its choice. The host class's held state is that of
the cycle before (section 4.4), so a host packet that becomes eligible 3 or
more cycles before a slot starts still takes that slot. A host CTRL packet
takes no slot. It is charged to the host class's deficit in flits like any
packet, and is handed to the NI over the CTRL lane of the streamer, which
works beside the SCAN lane in every cycle, including the first cycle of a
slot and the slots of an idle run. The two lanes reach the NI on their own
streams (``tx_valid_o[VNET_CTRL]`` and ``tx_valid_o[VNET_SCAN]``). The
scheduler sends no CTRL packet of its own. The packets of a job, its
``SCAN_SETUP`` included, are SCAN packets and take slots.

In hub mode the NI grants a CTRL flit the injection link only in a cycle in
which no SCAN flit can go, that is, while every open SCAN packet waits for a
credit or no SCAN packet is open or ready to open (Network Interface,
section 5.3). Every SCAN flit therefore leaves the NI in the same cycle as
it would without CTRL traffic, and a CTRL packet never delays a launch at
the injection link, also not one of a later slot. CTRL flits use the
cycles that the SCAN stream leaves free: ``S - 9`` link cycles of each slot
that carries a 9-flit packet, and the cycles in which the SCAN packets wait
for credits. In the routers, a CTRL packet that takes the same output link
as a SCAN packet competes with it in switch allocation, so it can lengthen
that packet's credit wait by up to its 2 flits. The margin of ``S`` over
the rate of section 7.3 must cover this.

A CTRL flit waits only while a SCAN flit is granted in every cycle. While
the SCAN packets do not wait for credits, this lasts at most the 9 flits of
one packet. In any case the run is at most the 18 flits that the two
buffers hold and 9 flits for each launch during it, which bounds it by
``(27 S - 9) / (S - 9)`` cycles for ``S`` of 10 or more (144 at
``S = 11``). At ``S = 9`` there is no bound: while every slot carries a
9-flit packet and the first hop takes a flit every cycle, a CTRL packet
waits until an empty, idle or short slot or a credit wait leaves a cycle
free, and the progress timer of its unit counts meanwhile.

6.6 Rates
---------

Each SCAN packet and each idle slot costs one slot of ``S`` cycles, whatever
its route and however long the mesh holds its flits. When every class is
backlogged with 9-flit packets, a class of weight ``w`` fills ``w`` slots in
each round, with packets or, while it is held, with held slots, and the
round lasts ``S`` times the sum of the weights of the classes that are
served, held or idle. A fenced cluster's run fills the slots that
its packets filled, so the round keeps its length in cycles and every other
class keeps its rate, as long as no launch slips. For example, 8 clusters at
weights 1, 2, 3, 4, 1, 2, 3, 4 make a round of 20 slots, which is 220 cycles
at ``S = 11``. When a weight-4 cluster is fenced, its 4 packets are replaced
by an idle run of 4 slots, 44 cycles, and the round stays at 220 cycles.

The same holds for a class that its credits or its answer allowance limit.
If a weight-4 cluster's credits cover only 2 packets a round, its turn
holds 2 packets and 2 held slots, still 4 slots, and its fence replaces
them by a run of 4. An allowance grows only with the slots of its own
cluster (section 6.8), so the fence of another cluster does not change it.
A slot of a held turn carries a packet whenever the class is eligible by
the first cycle of its held lead, so a credit-bound class loses only the
slots for which its credit returns later than that. A class whose next
packet has not landed in the DMA when the round robin reaches it is
passed, and that round is shorter by its slots. While the answer room is
short, the rates are not held, and a fence can change them (Interface
Specification, section 10.3).

A slip adds the cycles that its launch waited to the round. If the slips
add ``D`` more cycles to each round after a fence than before it, the other
clusters' rates fall by ``D / (20 S + D)`` in the example, so at ``S = 11``
a difference of 4.4 cycles a round reaches the 2% of the requirement.

Each slot that carries a 9-flit ``SCAN_DATA`` packet carries 8 payload
flits, and the expected SCAN payload of a run is 8 flits for each such slot,
counted by the reference model. With every slot filled by one, the link
carries 8 payload flits every ``S`` cycles, which is the figure below.

=====  ==================================
``S``  Payload flits a cycle, every slot
       filled
=====  ==================================
9      0.889
10     0.800
11     0.727
12     0.667
=====  ==================================

A SCAN packet shorter than 9 flits (a ``SCAN_SETUP``, the last
``SCAN_DATA`` packet of a job, or a short host packet) takes a whole slot
but is charged only its flits. A job's first turn starts with a deficit of
``9w`` flits. Its 1-flit ``SCAN_SETUP`` and ``w - 1`` data packets fill
the ``w`` slots of that turn and leave 8 flits, which pay for no 9-flit
packet, so the set-up adds no slot. A held slot is charged 9 flits, so a
held turn that starts with a 1-flit ``SCAN_SETUP`` also takes ``w``
slots. A turn takes one slot more than ``w`` only when the deficit left
after its 9-flit packets and held slots, at most 8 flits carried from
earlier turns included, pays for a last data packet of 8 flits or fewer.
``S = 9`` gives the full link rate for wafer sort, and there a launch slips
whenever a packet waits a cycle in the mesh, so the other clusters' rates
are not held.

6.7 Answer room
---------------

A job packet has answer room when the free count of the job event queue
(section 8.5) covers its count (Interface Specification, section 10.3).
The free count is a register computed from the next state, so it already
holds the reservation of a packet chosen in the cycle before, and a choice
in the next cycle never finds entries that are already reserved. The
cluster whose packet was chosen waits for that cycle anyway (section 7.1),
so a take needs no booking of its own. Entries given back at a credit
reach the free count a cycle late, which can only hold a packet for a
cycle longer.

Each ``hw_sched_cluster`` compares the free count (``free_i``) with each of
the 16 values of a count, from the register alone, and the DMA's count only
selects one of the results, beside the allowance compare of section 6.8. A
packet within its allowance whose count the free count does not cover is
held. Its held slots leave its allowance unchanged (section 6.8).

6.8 Answer allowance
--------------------

Each ``hw_sched_cluster`` keeps its cluster's answer allowance (Interface
Specification, section 10.3) in ``allowance_q``, 8 bits of quarter entries
that hold 0 to 128. The signals that drive and use it are listed below.

===================  ===============================================================
Signal               Meaning
===================  ===============================================================
``held_slot_i``      Held slot placed for the cluster (``serve_held`` and its class)
``job_grant_i``      Take of the cluster's job packet
``slot_length_i``    ``SLOT_CTRL[3:0]``, the ``S`` that each slot adds
``job_held_o``       The packet offered lacks a credit, its allowance or answer room
===================  ===============================================================

A packet of count ``k`` is within its allowance when ``allowance_q + S``
is at least ``4k``. A held slot placed while the packet is not within its
allowance sets ``allowance_q`` to the lesser of 128 and ``allowance_q + S``,
one placed for a packet within it leaves ``allowance_q`` unchanged, and a
take sets it to the lesser of 128 and ``allowance_q + S - 4k``. The allowance is cleared in every cycle in which
the cluster is not ACTIVE or its job is not Admitted, so a slot placed in
such a cycle adds nothing.

The allowance is part of the packet's eligibility, which lies on the long
path from the DMA's offer through the round robin to the choice (Synthesis
and Timing, section 5). ``allowance_q + S`` is therefore formed from
registers and compared with ``4k`` for each of the 16 values of a count in
advance, and the DMA's count only selects one of the 16 results, beside the
room compare of section 6.7. The two new values are likewise formed ahead
of the choice, ``allowance_q + S`` from registers and ``allowance_q + S -
4k`` from the offered count, and the held slot and the take only select one
of them in front of the register.

7. Injection
============

7.1 Choices and takes
---------------------

A choice is a host packet, a job packet or an idle slot run. SCAN packets
and runs enter the SCAN queue, a ``hw_fifo`` of 2 entries: the entry that
holds the slot in progress or the next one, and one behind it. A host CTRL
packet enters the CTRL lane, which holds one packet. The round robin
chooses a SCAN packet or a run only while the SCAN queue has a free entry,
and a CTRL packet only while the CTRL lane is empty, both from flops. The
take of a job packet (``take_valid_o`` with the cluster) is registered and
reaches the DMA in the cycle after the choice, so at most two taken packets
are not yet fully streamed. In that cycle the DMA's offer still shows the
chosen packet. The cluster's class is then shown to the round robin as
eligible, with a length of 0 and no room, so the round robin waits at it
without serving it, leaving it or changing its deficit. The next decision
sees the DMA's offer of the packet after it. A cluster that becomes
DRAINING in that cycle is left as usual. The choice of a job packet spends
the cluster's SCAN credit, pushes an entry
marked as a job packet into the cluster's window of uncredited SCAN
packets, and reserves ``pkt_info.answers`` entries of the job event queue,
or 1 entry for a one-flit ``SCAN_SETUP``. A packet leaves its queue when
its tail is loaded into the lane's output register, and a run in the first
cycle of its last slot.

7.2 Streamer
------------

Each lane has a registered output flit. The SCAN lane loads the head of the
oldest queued packet as soon as the head is available and the register is
empty or its flit is taken, and offers the head to the NI only from the
first cycle of the slot that it takes (section 6.3). It then loads the
next flit whenever the NI takes one. Between a packet's tail and the next
slot's first cycle the SCAN stream carries nothing. The CTRL lane loads a CTRL packet's first flit in the cycle
after its choice and the next whenever the NI takes one, with no regard to
the slots.

A host packet's flits come from the host's pending payload, and each host
has one pending packet, so the two lanes never read the same host. A job
packet's flits come from a ``hw_fifo`` of 2 flits that takes the DMA's
flits whenever it is not full, so ``dma_ready_o`` depends on no link input
and the DMA can present the next packet's head while the current one is
still streamed. While the buffer is empty, the lane loads a flit straight
from ``dma_flit_i`` and the buffer does not keep it. This makes up the cycle
that the registered take costs. With a DMA that keeps to the timing of
Interface Specification, section 14.8, a job packet's head is in the
register by the fourth cycle after its choice once the previous packet's
tail has been loaded, so a packet chosen 4 or more cycles before a slot
starts takes that slot. The head and tail bits sent
are those of the flit count of the choice, and an assertion checks them
against the DMA's.

7.3 Controller NI
-----------------

The controller NI has two SCAN packet buffers, written in turn, and keeps
up to two SCAN packets open, one on each SCAN VC (Network Interface,
section 5.3). It takes a SCAN head only while the buffer in turn is empty,
and then takes the rest of the packet without a stall, so
``tx_ready_i[VNET_SCAN]`` is low at a launch while the buffer in turn
holds a packet, whatever the other buffer holds. The buffer in turn holds
the packet launched two launches earlier and is empty again in the cycle
after that packet's tail is granted the link.

The NI can grant a packet's head in the cycle after its tail is handed, and
grants its 9 flits in 9 cycles when nothing holds it. The older open packet
has the first claim on the link, and CTRL flits take only the cycles that
no SCAN flit can use (section 6.5), so neither the younger packet nor CTRL
traffic adds to a packet's wait. Launches then do not slip as long as the
two SCAN VCs together send one 9-flit packet in ``S`` cycles or faster. A
VC takes a new packet only once all its 4 credits are back, so their
sustained rate is set by the credit loop of the first hop, which the hops
behind it can lengthen. The rates for the loops of the mesh are listed
below, with the smallest ``S`` that they keep up with. Where the two are
equal, the stream has no margin.

===========  ========================  =============  ===========
Credit loop  Two VCs send              Cycles a       Smallest
(cycles)                               packet         ``S``
===========  ========================  =============  ===========
3            1 packet in 9 cycles      9              9
5            3 packets in 31 cycles    10.3           11
6            2 packets in 23 cycles    11.5           12
7            1 packet in 12 cycles     12             12
===========  ========================  =============  ===========

On the earlier design, with one SCAN packet open at a time, each 9-flit
packet of ``share_fair`` waited 1 to 3 cycles for credits between its head
and its tail behind the lookahead router's first hop.

8. Answers
==========

8.1 Decode
----------

The sink takes one flit per cycle, except as described at the end of this
section. A message is decoded when its tail arrives. The cluster is
``y * MeshX + x`` of the head's ``src``, which must be a cluster endpoint of
the build. The effect of each message type is listed below.

=================  ================================================================
Type               Effect
=================  ================================================================
``CREDIT``         CTRL and SCAN credits added, one uncredited SCAN packet closed
                   for each SCAN credit. Not queued.
``HEARTBEAT``      Restarts the progress timer of the unit in fields [1:0]. Not
                   queued.
``SCAN_RESULT``    Charged to the cluster's uncredited SCAN packets. With
                   ``credit`` set, also a SCAN credit in the next cycle (below).
``COMPL``          Unit SCAN is charged to the uncredited SCAN packets, every other
                   unit to that unit's command, as a final answer
``RD_DATA``        Charged to the REGS command as a final answer
``MBIST_FAIL``     Charged to the MBIST command
``LRC_REPORT``     Queued in the report entry of its cluster (section 8.3)
Any other type     Queued in the completion queue without a reservation
=================  ================================================================

An answer charged to an uncredited SCAN packet that is a job packet goes to
the job event queue, and every other answer to the completion queue. A
message from a source that is not a cluster of the build changes no cluster
state. Its answer is queued without a reservation and with cluster field 0.

A ``SCAN_RESULT`` with ``credit`` set is split in two. In the cycle after
its flit is taken the sink passes it on as the answer, with ``credit``
cleared, so the field is zero in both queues. In the next cycle it passes on
a ``CREDIT`` of one SCAN packet (``credit_fields_t.scan = 1``, tag zero)
from the same source, which takes effect as a ``CREDIT`` message would.
``rx_ready_o[VNET_CTRL]`` is low in the cycle in which the answer is passed
on, and the controller NI's inbound CTRL queue holds the next flit meanwhile.

8.2 Reservation rules
---------------------

An answer charged to a command takes one of that command's entries if the
unit has a command outstanding with entries left. A final answer also
clears the unit's outstanding flag and gives back the entries left.

An answer charged to the SCAN packets takes one entry of the oldest
uncredited SCAN packet that still has entries left. The interface
specification only bounds the answers of each packet, and a result of a
younger packet can arrive before the older packet's credit, because the NI
may send several credits in one ``CREDIT``. Charging the oldest packet that
has entries left keeps the total reservation at or above the answers still
to come. A SCAN credit closes the oldest uncredited packet and gives back
its entries left to the queue that it was reserved in. The SCAN credits of a
``CREDIT`` close at most as many packets as are uncredited.

Credits beyond the NI queue depth of 4 are capped at 4. Both cases are
protocol errors that an assertion reports.

8.3 Reports and answers without a reservation
---------------------------------------------

Each cluster has one report entry in the completion queue and a busy flag
for it. An ``LRC_REPORT`` from a cluster whose flag is clear is queued, sets
the flag and is not counted. The entry is marked as a report entry in the
queue. When ``CQ_POP`` removes a marked entry, the flag of its cluster
clears at the same edge and ``report_credit_o`` of that cluster is high in
the next cycle, for one cycle. The LRC sends no report without the credit,
so a report never meets a busy flag unless the LRC breaks the protocol.

Any other message that finds no reservation, an ``LRC_REPORT`` that meets a
busy flag or comes from a source that is not a cluster included, is counted
in ``SCHED_STATUS[15:8]``. It is queued in an answer entry only while more
than 9 answer entries are free, so that a packet chosen in the same cycle,
which may reserve 9, still finds its room. A message that is not queued is
counted in ``SCHED_STATUS[23:16]``. Neither raises an interrupt or holds the
inbound stream. The job event queue takes only answers with a
reservation.

8.4 Completion queue
--------------------

The completion queue holds ``32 + Clusters`` entries of head fields, type,
tag, cluster, tail data and the report mark, which is not read by the hosts.
``CQ_POP`` removes the oldest. The answer entries are the queued entries
without the mark, and the reservation total and the answer entries together
never exceed 32. The free count that packets reserve from is 32 less those
two, so the report entries are never given to answers.

A matched answer moves one entry from reserved to queued in the cycle in
which it is queued. The entries given back by a final answer or a SCAN
credit are subtracted from the reservation total one cycle later. For that
cycle the free count is smaller than it could be, which is safe.

8.5 Job event queue
-------------------

The job event queue holds 32 answer entries and one end entry for each
cluster, in one queue of ``32 + Clusters`` entries that takes an answer and
an end event in the same cycle, the answer first. An entry holds the kind,
cluster, type, tag and fields. An end event keeps its status and cause in
the field bits, and ``event_o`` shows them in its own fields. The answer
entries follow the rules of the completion queue: the free count is 32
less the answers queued and the entries reserved, it is a register computed
from the next state, and remainders given back by credits are applied one
cycle late.

9. Fencing
==========

9.1 State machine
-----------------

``hw_sched_fence`` keeps the state (ACTIVE, DRAINING, FENCED), the pending
release, the causes since the last release and the units whose timer
expired. A cause in an ACTIVE cluster makes it DRAINING in the next cycle.
The causes are the following.

* Power: the synchronized ``pwr_ok_i`` was high in the cycle before and is
  low, or it is low while the cluster has a job in any state but NONE. The
  previous value resets to 0.
* Progress: a progress timer has reached ``PROGRESS_TIMEOUT``.
* Job timer: ``JOB_TIMEOUT`` is not zero and the job timer has reached it.
* Host: a ``CL_CTRL`` write with the fence bit while the cluster is ACTIVE.

Causes that come while the cluster is DRAINING or FENCED are recorded and
change nothing else. A fence bit written to a cluster that is not ACTIVE is
not a cause and is not recorded. A DRAINING cluster becomes FENCED in the
cycle after the first cycle in which its 4 CTRL and 4 SCAN credits are home
and no REGS or MBIST command is outstanding. An LRC command does not hold the drain,
because the LRC answers it itself. In the cycle of that decision the
cluster's ADMITTED or ENDING job ends FENCED and its cost is released.
Packets chosen before the cycle in which the cluster became DRAINING stay in
their queue and are launched and streamed whole, because the streamer does
not look at the fence state. From that cycle the round robin places an idle
slot run at each arrival at the cluster (section 6.4).

A release written while the cluster is FENCED is held pending. The cluster
becomes ACTIVE in the cycle after the first cycle in which the release is
pending and ``pwr_ok_i`` and ``chain_loaded_i`` are both high. Its timers,
causes and expired units are then cleared.

9.2 Timers
----------

The REGS, SCAN and MBIST units of each cluster have a 16-bit progress
timer, and each cluster a 32-bit job timer. Both saturate. A progress timer
counts while its unit has a command outstanding or, for the scan host,
while a SCAN packet of the cluster is uncredited. It is zero while it does
not count and restarts from zero on an answer charged to the unit, on a
``HEARTBEAT`` naming the unit and, for the scan host, on every SCAN credit,
whether it comes in a ``CREDIT`` or in a ``SCAN_RESULT``. It expires while
it counts and its value is at or above ``PROGRESS_TIMEOUT``. The job timer
counts while the cluster's job is ADMITTED or ENDING and expires likewise
against ``JOB_TIMEOUT``. With a timeout of ``T``, a unit that stops
answering right after its last answer makes the cluster DRAINING ``T + 3``
cycles after the cycle in which the NI handed that answer's tail to the
scheduler. When that answer is a ``SCAN_RESULT`` that carries a credit, the
credit restarts the timer once more a cycle later, which makes it
``T + 4``.

10. Assertions
==============

The concurrent assertions of the unit are listed below. They are written
with the project's assertion macros and run in every simulation.

=============================  ====================================================================
Module                         Properties
=============================  ====================================================================
``hw_sched``                   Host choice eligible and fits, one cluster matches an answer, one
                               take per choice, takes only of offered packets of ACTIVE clusters
                               with an admitted job, a take's count within the free count, no
                               choice of the cluster taken in the cycle before, idle slots only
                               for non-ACTIVE clusters,
                               ``fence_o`` matches the state, queue level on interrupt bit 0
``hw_sched_regs``              One register selected, writes by the owner, one commit at a time,
                               legal timeout, weight and slot length, one control a write,
                               answer known
``hw_sched_host``              Chosen only when offered, sent only when chosen, one pending
                               packet, pending length and VNET legal, no write after the lock
                               left, unit SCAN exactly for SCAN packets, MBIST and LRC only for
                               one-flit packets, one entry for REGS
``hw_sched_cluster``           Credits within 0 to 4, spent only when held, SCAN credits plus
                               uncredited packets equal 4, one command per unit, every unit answer
                               finds its unit's command outstanding, a non-final answer leaves an
                               entry for the final one, entries left at most 9 and zero when idle,
                               credits close only uncredited packets, one grant a cycle, nothing
                               chosen for a DRAINING cluster, window never mixes host and job
                               packets, allowance at most 128, a take within the allowance and
                               the free count, a held packet short of a credit, its allowance or
                               its room, held slots only for a held packet, the allowance left
                               by a held slot and by a take, allowance cleared outside ACTIVE
                               and Admitted
``hw_sched_fence``             Legal state, release only when FENCED, no causes while ACTIVE,
                               FENCED only when drained and never straight from ACTIVE, an
                               expired timer makes an ACTIVE cluster DRAINING and an ended drain
                               makes it FENCED in the next cycle
``hw_sched_job``               Admission within the budget, admitted sum equals the costs of the
                               admitted jobs, sum kept within the budget unless the budget was
                               lowered and never raised while above it, one admission a cycle and only of READY jobs of
                               ACTIVE clusters, takes only of admitted jobs, cost stable while
                               READY, no job while an end event waits
``hw_sched_age``               Total order of the members, one oldest candidate
``hw_sched_drr``               One position, a served packet fits its deficit, eligible and with
                               room, an idle run only for a class idle since its arrival and as long
                               as its weight, a held slot only for a held class with 9 flits of
                               deficit, room and an empty SCAN queue,
                               targets are stops and passed classes are not, deficit bound,
                               quantum plus 8 flits on arrival, weights not zero
``hw_sched_pace``              Slot length within 9 to 15 and stable through a slot, a slot
                               starts exactly ``S`` cycles after the last unless a launch waits,
                               a slip counted only for a head handed after its slot's first
                               cycle, count saturates
``hw_sched_stream``            Handshake on every VNET and on the DMA flits, pushes legal and only
                               into a free entry, SCAN heads only in the first cycle of a slot,
                               CTRL lane only CTRL
                               packets of at most 2 flits, no SCAN head offered in an idle or empty
                               slot, at most two takes open, DMA flits only
                               of taken packets with matching head and tail, a DMA flit passed
                               straight to the lane only from an empty buffer, whole packets on
                               each lane
``hw_sched_sink``              Handshake on CTRL, no traffic on other VNETs, heads and tails in
                               order, ready high except in the cycle after a result with
                               ``credit``, that result passed on as a SCAN answer and then as a
                               credit, no flit taken while the answer is passed on
``hw_sched_cq``                Reservation at most 32, answers queued plus reserved at most 32, free
                               count consistent, a matched answer always has room, a reservation
                               fits, a report with a clear busy flag always has room, a report
                               never meets its cluster's busy flag, marked entries equal the busy
                               flags, a credit only after a pop and never for a busy entry
``hw_sched_jq``                Event handshake, no overflow, answer reservations at most 32, free
                               count consistent, a reservation fits, at most one end entry per
                               cluster
=============================  ====================================================================

11. Verification status
=======================

The results in sections 11.1 to 11.3 were measured on the earlier design,
whose idle slots were paced by a running average of the controller NI's
SCAN rate. Sections 11.4 and 11.5 hold the runs on the slot grid of section
6.3, which repeat the sharing tests of section 11.3 and none of the rest.
Section 11.7 holds the runs on the registered host offer (section 4.4) and
the held turns (section 6.2).

11.1 Lint and synthesis
-----------------------

The unit was linted with Verilator (``-Wall``) and slang, alone and in the
whole design, for the small and the large build, without warnings. The
synthesis lint of the whole design found no latch, loop, undriven or
multiply driven net in either build.

Synthesized alone for the large build at the slow ASAP7 corner, with 700 ps
of input and output delay on every port but the clock and the reset, the
unit met the 2.78 ns clock with 236 ps to spare in 53,911 cells, of which
``hw_sched_pace`` takes 320. The report entries of the completion queue
(section 8.3) were added later, and the unit was not synthesized again. The longest path runs from ``pkt_info_i``
through a cluster's eligibility into the deficits of the round robin, so it
assumes that the DMA drives ``pkt_valid`` and ``pkt_info`` from flops.

11.2 Unit smoke test
--------------------

A smoke test of the unit ran in both simulators for both builds, with
stand-ins for the DMA, the clusters and the controller NI, and with
assertions on. The NI stand-in holds 18 SCAN flits and sends each packet
once it holds all of it, over two VCs of 4 credits each, as the NI does.
The DMA stand-in checks every job event. The cases are listed below.

============  ==================================================================================
Case          Checks
============  ==================================================================================
admit         Oldest first with cluster order in one cycle, a younger job that fits held behind
              an older one that does not, over-budget job ended at once, a lower budget ending
              a waiting job, ``JOB_STATUS``, results and end events, a stopped job
regs          Reset values, refused values, unmapped entries, host fence of an idle cluster, a
              second fence that changes nothing, host CTRL and SCAN packets, a host SCAN packet
              held until the job ends
power         Power fall with a running job, jobs offered to a fenced cluster ended FENCED (one
              of them over the budget), host command to a fenced cluster answered FENCED,
              release held until power and chain, job timer, power fall recorded while FENCED
random        Four jobs a cluster under random backpressure on the link, the DMA flits and the
              job events, every result and end event
share         Shares at weights 1 to 4 over 40,000 cycles, payload rate, fence of a cluster that
              stops accepting, the others' rates over 40,000 cycles after it, release and a new
              job. Run with the NI sending a flit every cycle (cluster 1 stops), with the NI
              limited to 9 flits in 15 cycles by a 7-cycle credit loop (cluster 3 stops), and
              with the DMA showing each head at the latest time that Interface Specification,
              section 14.8 allows (cluster 3 stops)
timers        Heartbeats holding a fence off, a muted REGS unit fenced, an LRC command that
              neither fences nor holds a drain, power low from reset with a job
end_order     End events of jobs that end in one cycle in cluster order
reset         Reset in mid-traffic, then registers, outputs and a new job
============  ==================================================================================

Both simulators gave the same results. Every case passed in the large
build. In the small build every case passed except the three runs of the
share case, whose rate check failed. The share figures are listed below,
as the change of each other cluster's rate after the fence.

========================  ========================  ==================
Share run                 Small build               Large build
========================  ========================  ==================
NI at one flit a cycle    -3.2% to -3.3% (failed)   -0.9% to -1.8%
NI limited by the mesh    -4.1% to -4.6% (failed)   -0.7% to -1.5%
DMA heads at the latest   -7.1% to -7.2% (failed)   -1.4% to -1.9%
========================  ========================  ==================

In every run each share was within 0.5% of its weight, the stopped cluster
was fenced 1,023 to 1,190 cycles after it stopped, and where the NI sent a
flit every cycle the link carried 8 payload flits in every 9 cycles, also
with the DMA's heads at the latest time. The random and mesh-limited share
cases of the large build also ran in the team's simulator from a random
initial state and passed. The smoke test is not in the project's test list.

11.3 Top-level tests
--------------------

The top-level tests that ran with the unit in place are listed below with
their results. The first group holds the tests named ``top_`` and
``path_``, of which the 22 of the small build ran in Verilator.

==========================================  =====  ===============  ===============
Tests                                       Count  Team simulator   Verilator
==========================================  =====  ===============  ===============
Register access and host path               26     26 passed        22 passed
Jobs through the DMA                        17     17 passed        17 passed
Weighted sharing and fencing, large build   10     9 passed         9 passed
==========================================  =====  ===============  ===============

``share_fair`` failed in both simulators on its payload check (107,743
payload flits in 200,000 cycles against 177,650). Its shares were within
0.1% of the weights. The link carried 0.606 flits a cycle, because each
9-flit packet took 15 cycles in the mesh, and the NI held the streamer back
in the other cycles. In ``share_isolation`` the other clusters' rates fell
by 0.59% to 0.87% in both simulators, where the idle slot of the earlier
design, which counted its cycles from the tail handed to the NI, had let
them rise by 17.2% to 17.5%. The stopped cluster was fenced 1,067 cycles
after it stopped.

11.4 Slot length
----------------

The reset value of ``SLOT_CTRL`` is set by measurement. It is the smallest
``S`` at which ``share_isolation`` moves every other cluster's rate by at
most 1.5% (the target is 2%) and at which no launch slips in
``share_fair``, ``share_isolation`` and ``share_weights``. These tests
print on their ``MEASURE`` lines the other clusters' rate change, the
fence time, the slip count of ``SLOT_STATUS`` and the SCAN payload, whose
expected value is 8 flits for each slot that carries a 9-flit
``SCAN_DATA`` packet (section 6.6). The runs, made with ``make test-team``,
are listed below. The tests named ``share_isolation_s9`` to
``share_isolation_s12``, ``share_fair_s12`` and ``share_weights_s12`` write
their ``S`` before the jobs start. The rows marked "reset" ran
``share_fair`` and ``share_isolation`` with ``S`` as the reset value, and
the row of 13 ran both with ``+SLOT=13`` given to the simulator, as no
test of the list writes 13.

=========  ========================  =========================  ==========  ========
``S``      Worst rate change         Slips in ``share_fair``    Fence time  Rule met
           in ``share_isolation``    and ``share_isolation``
=========  ========================  =========================  ==========  ========
9          1.60%                     11,717 of 18,517           1,110       No
10         2.05%                     5,464 of 18,031            1,072       No
11 reset   0.22%                     2 and 2                    1,108       No
12         0.24%                     0 and 0                    1,186       No
12 reset   0.24%                     1 and 1                    1,179       No
13         0.26%                     0 and 0                    1,130       Yes
13 reset   0.26%                     0 and 0                    1,120       Yes
=========  ========================  =========================  ==========  ========

The slip counts at 9 and 10 are those of ``share_isolation`` alone, out of
its launches. The fence time runs from the stop to interrupt bit 1, in
cycles. At 12 a launch slipped once in about 16,000 in each test, and only
with the grid's phase that the reset value gives, so 12 has no margin for
the mesh's longest credit waits and the reset value is 13. At the reset
value ``share_fair`` carried 123,077 payload flits in 200,000 cycles,
exactly 8 flits every 13 cycles, and every share was within 0.2% of its
weight's. ``share_weights`` at the reset value had no slip either, with
every share within 0.4% of its weight's. A host reading a register of cluster 0 every 200 cycles
(``share_polled_s12``) left the other clusters' rates within 0.24% and
caused no slip at 12.

11.5 Slot grid runs
-------------------

The runs on the merged design at the reset ``S`` of 13 are listed below.
The tests ran at the seeds of the test list, in the team's simulator with
``make test-team FULL=--full`` and in Verilator with ``make test-verilator
COVERAGE=0``, with ``ONLY`` naming the tests. ``make test`` holds
``share_fair``, ``share_isolation``, ``share_weights``, ``share_polled`` and
``share_isolation_mid_turn`` back from the team's simulator, and ``make
test-full`` runs them there.
The figures are those of Weighted Sharing and Fencing Test Plan, section
5.4.

===================================================  ==========================================
Run                                                  Result
===================================================  ==========================================
``make lint``                                        No warning in either build
``share_fair``, ``share_isolation``,                 Passed in both simulators
``share_weights``, ``share_polled``,
``share_deficit_cap``
``pace_fence_open``, ``pace_power_open``,            Passed in both simulators
``pace_same_cluster``, ``pace_slot_rewrite``,
``pace_slot_regs``, ``pace_lone_cluster``
``tile_ni``, ``tile_ni_init``, ``tile_ni_hub``,      Passed in both simulators
``tile_ni_fence``, ``tile_ni_fence_midpacket``
``job_reg_table``, ``job_all``, ``path_scan_multi``  Passed in both simulators
Formal tasks ``budget``, ``fence`` and ``slot`` of   Proved by k-induction in 150 s, 78 s and
``formal/sched/sched.sby``                           85 s before the merge, not run again
``top_random``, ``job_random_1``                     Passed in the team's simulator before the
                                                     merge, not run again
===================================================  ==========================================

The share figures of the tests at the reset value are listed below beside
their targets.

==================================================  ==================  =============  ====
Figure                                              Measured            Target         Met
==================================================  ==================  =============  ====
Largest share error, ``share_fair``                 0.1%                3%             yes
Largest share error after the weight change,        0.4%                3%             yes
``share_weights``
Largest share error before the stop,                0.2%                3%             yes
``share_isolation``
Worst rate change of the others after the fence,    0.26%               2%             yes
``share_isolation`` and ``share_polled``
Fence time, ``share_isolation``                     1,120 cycles        2,048 cycles   yes
Slips in each of the four sharing tests             0                   0              yes
SCAN payload, ``share_fair``                        123,077 flits in    123,077 flits  yes
                                                    200,000 cycles      (8 every 13
                                                                        cycles)
==================================================  ==================  =============  ====

``pace_fence_open``, ``pace_power_open`` and ``pace_same_cluster`` write a
slot of 9 before their jobs. At 13 the mesh kept up with the grid, and in
the team's simulator none of the three reached its case of two open SCAN
packets, so each failed. At 9 each reached it, with slips that these tests
allow.

``pace_slot_rewrite`` had failed on the first RTL of the slot grid with 151
slips counted against 152 launches off the grid after the rewrite to 9.
The count follows section 6.3. The test read the monitor's count only after
the read of ``SLOT_STATUS`` had returned, so a launch that slipped while the
read was under way was in the monitor's count and not in the value read. The
test now compares the count with the monitor's figure from before the read.
In the run at the reset value it counted 150 slips at 9 against 150
launches off the grid, 149 of them before the read.

``tile_ni_hub`` checks every cycle of the hub-mode NI against the rules of
Network Interface, section 5.3: the ready of the buffer in turn, heads in
hand-over order, the older open packet first when it has a credit, VC 0
first, and no CTRL flit in a cycle in which a SCAN flit could go. In one
run it saw 468 cycles with two SCAN packets open, 242 grants to the younger
one and 59 CTRL flits sent between SCAN flits. It also holds back the
credits of the older packet's VC until the younger packet has left, and
checks that the next head waits for the older packet's buffer.

11.6 Formal proofs
------------------

The unit's proofs run on the 2x1 mesh with the queue depths of the package.
The Verification Plan (section 5.2) gives their rules, results and times.
The admission within the budget, the fence of a unit without progress and
the round robin's choice of an eligible class are proved by k-induction.
The queue properties (no overflow of either queue, every answer within its
reservation, a report sent with its credit queued in its cluster's report
entry and the credit conserved) are checked from reset to a bound that
fills neither queue (``make formal``). Their induction (``make
formal-full``) does not decide within CI's time.

11.7 Registered take
--------------------

The take of section 7.1 was registered after the runs above. On that RTL
the tests below passed, and so did the proofs ``serve``, ``answers_bmc``
and ``slot``, each run alone as ``make proof-sched@TASK``. Synthesis was
not run on it.

=====================================  ==========  ==============================================
Tests                                  Simulator   Result
=====================================  ==========  ==============================================
17 ``job_`` rows of the small build    Verilator   All passed
``job_all_large``,                     Team        All passed
``pace_lone_cluster``,
``pace_same_cluster``,
``pace_ready_phase``,
``share_deficit_cap``
``share_fair``                         Team        Shares within 0.1%, 123,077 payload flits
                                                   against 123,077, 15,363 slots as the model's,
                                                   no slip in 15,860 launches
=====================================  ==========  ==============================================

The figures of ``share_fair`` are those of the run before the change. In
``pace_ready_phase`` a packet chosen with the lane idle was launched 4 to 13
cycles after its choice when it was chosen 4 or more cycles before a slot
started, and 14 to 16 cycles after it otherwise, as before the change.

11.8 Held turns and the registered host offer
---------------------------------------------

The runs on the RTL with the registered host offer and the held turns are
listed below, at the reset ``S`` of 13 and the seeds of the test list. The
large-build tests ran in the team's simulator only, because their
Verilator build does not fit beside the other work on the machine.

===================================================  ==========================================
Run                                                  Result
===================================================  ==========================================
``make lint``, ``make elab``                         No warning, latch, loop, undriven or
                                                     multiply driven net in either build
The 46 ``job_``, ``path_`` and ``top_`` tests        Passed in Verilator
that the test list runs in Verilator
``share_fair``, ``share_isolation``,                 Passed in the team's simulator
``share_weights``, ``share_isolation_mid_turn``,
``share_isolation_held``,
``share_deficit_cap``, ``pace_fence_open``,
``pace_power_open``, ``pace_same_cluster``,
``pace_slot_rewrite``, ``pace_slot_regs``,
``pace_lone_cluster``, ``pace_ready_phase``,
``share_polled``, ``top_random``,
``top_random_large``, ``top_regs_large``,
``job_reg_table_large``, ``job_all_large``,
``path_mbist_jtag``, ``path_scan_jtag``,
``path_reset_tap``, ``path_large_smoke``,
``fence_release``, ``fence_hung_polled``,
``fence_job_timer``
Formal tasks ``serve``, ``slot``, ``fence`` and      Proved by k-induction
``budget`` of ``formal/sched/sched.sby``
Formal task ``answers_bmc``                          No failure to its bound of 10 cycles
Formal task ``answers`` (k-induction)                Not run, as in CI
===================================================  ==========================================

The figures of the sharing tests are listed below.

==================================================  ===============  =============
Figure                                              Measured         Target
==================================================  ===============  =============
Largest share error, ``share_fair``                 0.1%             3%
Largest share error, ``share_weights``              0.4%             3%
Largest share error before the stop,                0.2%             3%
``share_isolation``
Worst rate change of the others after the fence,    0.11%            2%
``share_isolation``
Worst rate change, ``share_isolation_mid_turn``     0.52%            2%
Worst rate change, ``share_polled``                 0.19%            2%
Worst rate change, ``share_isolation_held``         0.17%            2%
Share of the held cluster before the stop,          9.3% of 20%      printed
``share_isolation_held``
Fence time, ``share_isolation``                     1,120 cycles     2,048 cycles
Slips in every sharing and pacing test at 13        0                0
Held slots in ``share_fair`` and ``share_weights``  0                printed
Held slots in ``share_isolation``                   12               printed
Held slots in ``share_isolation_held``              920              printed
Held slots in ``pace_lone_cluster``                 573 beside 769   printed
                                                    launches
==================================================  ===============  =============

In every sharing test the slot sequence matched the reference model of the
slot grid in every window compared. The model takes every backlogged class
to be eligible at its turn, so it predicts no held slot. In ``pace_lone_cluster``
the lone cluster's credits cover 4 packets of a loop longer than 4 slots,
so it holds its turn and gives up most slots between its credit returns.
In ``share_isolation_held`` the weight-4 cluster's chains are ready in 5%
of the cycles, so its credits fill fewer than half of its slots and it
holds the rest. Its fence replaced those turns by idle runs of the same
length, and the others' rates held. ``pace_ready_phase`` first failed on
the new rule, because a cluster paced
by its credits now takes its packets only at the phases at which its held
slots leave the queue. It now paces its cluster by the memory's beats
instead (Weighted Sharing and Fencing Test Plan).

11.9 Late held slots
--------------------

Held slots have been placed within the held lead of section 6.2 since the
runs of section 11.8. The runs on that RTL are listed below, at the reset
``S`` of 13 and the seeds of the test list. The large-build tests ran in
the team's simulator only.

===================================================  ==========================================
Run                                                  Result
===================================================  ==========================================
``make lint``, ``make elab``                         No warning, latch, loop, undriven or
                                                     multiply driven net in either build
The 31 ``job_`` rows of the small build              Passed in Verilator
``share_fair``, ``share_weights``,                   Passed in the team's simulator
``share_isolation``, ``share_isolation_held``,
``share_deficit_cap``, ``pace_slot_rewrite``,
``pace_fence_open``, ``pace_lone_cluster``,
``pace_ready_phase``
``pace_ready_phase`` with the stimulus of section    Passed in the team's simulator, on a copy
11.8 (memory beats in 5% of the cycles)
Formal tasks ``serve``, ``slot``, ``fence`` and      Proved by k-induction
``budget`` of ``formal/sched/sched.sby``
===================================================  ==========================================

The figures that changed are listed below. The others are those of
section 11.8.

==================================================  ===============  =============
Figure                                              Measured         Target
==================================================  ===============  =============
Run of ``pace_lone_cluster``                        15,496 cycles    printed
Held slots in ``pace_lone_cluster``                 382 beside 769   printed
                                                    launches
Held slots in ``pace_ready_phase``                  405              more than 0
Fewest takes with the lane idle at one phase,       1 (phase 10)     more than 0
``pace_ready_phase``
Run of ``pace_ready_phase`` with the stimulus of    61,502 cycles,   printed
section 11.8                                        0 held slots
==================================================  ===============  =============

The run of ``pace_lone_cluster`` is 6 cycles longer than the 15,490 cycles
that it took before held turns (Weighted Sharing and Fencing Test Plan).
Its held slots fell from 573 to 382, because a credit that is back by the
first cycle of a slot's lead now fills that slot. ``pace_ready_phase`` again runs the
stimulus that it had before section 11.8, with the chains of cluster 10
ready in half of the cycles, and its held slots delayed no take that it
judges. It now requires held slots, so that the takes are judged beside
them. Phase 10 of the slot saw only one take with the lane idle, so this
check has little margin at the test's seed. Synthesis was not run on this
RTL.

11.10 Answer room without claims
--------------------------------

The runs on the RTL without the answer room claims, whose allowance counts
a slot's own ``S`` towards its packet (sections 6.7 and 6.8), are listed
below, at the reset ``S`` of 13 and the seeds of the test list. Synthesis
was not run on this RTL.

===================================================  ==========================================
Run                                                  Result
===================================================  ==========================================
``make lint``                                        No warning in either build
The 97 ``share_``, ``job_``, ``path_``, ``pace_``    96 passed, 45 in Verilator and 52 in the
and ``fence_`` rows that ``make test`` runs          team's simulator. ``share_room_fence_large_c4``
                                                     failed on its rate check (Weighted Sharing
                                                     and Fencing Test Plan, section 5.11)
Formal tasks ``serve``, ``room``, ``slot``,          Proved by k-induction
``fence`` and ``budget`` of
``formal/sched/sched.sby``
Formal task ``answers_bmc``                          No failure to its bound of 10 cycles
Formal task ``answers`` (k-induction)                Not run, as in CI
``make mutants MUTANTS_ONLY='^sched$' JOBS=3``       All 6 rows of hw_sched killed
===================================================  ==========================================

11.11 Allowance held-slot rule
------------------------------

The runs on the current RTL, in which a held slot adds ``S`` only while its
packet is beyond its allowance (section 6.8), are listed below. The fence
rows count their rates over whole allowance periods of 32 rounds.

===================================================  ==========================================
Run                                                  Result
===================================================  ==========================================
``make lint``                                        No warning in either build
``make test-team`` over the ``share_``, ``job_``,    141 passed, 0 failed, the six
``path_``, ``pace_``, ``fence_``, ``top_`` and       ``share_room_fence`` rows at 0.00% change
``repair_`` rows
Formal task ``room`` of ``formal/sched/sched.sby``   Proved by k-induction in 10 s
``make synth``, ``SYNTH_SEED=1 make synth``          Pass, 78.8 ps and 41.8 ps for hw_sched
                                                     (Synthesis and Timing, section 4)
``make pnr``                                         Both builds pass, 39.3 ps (small) and
                                                     18.1 ps (large) of setup slack at WC
===================================================  ==========================================

12. Known limits
================

A cluster whose power falls is FENCED and stays so until a release is
written (Interface Specification, section 10.5), also after power returns.
The tests that switch a cluster off and on again while it keeps working
(``repair_power_request``, ``repair_power_shift`` and
``repair_mbist_abort``) therefore clear interrupt bit 1 and write the
release, and only then expect the cluster to run commands again. They pass
in the team's simulator (Test, Repair and Reboot Test Plan, section 7).

The rates of section 6.6 hold only while no launch slips and every class
has its next packet landed in the DMA when its turn comes. A class that is
passed for want of a landed packet shortens the round, and its fence then
lengthens it again. A turn that ends with a data packet of 8 flits or fewer
can take one slot more than the class's weight (section 6.6). A held class
gives up the slots of its turn for which its credits come back within the
held lead of the slot start (section 6.2). Such a credit then waits for the
next slot of the class's turn or for its next turn.
