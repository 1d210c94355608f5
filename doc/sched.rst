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
every cluster, consumes every inbound CTRL message at link rate, and fills
two queues with the answers: the completion queue that the hosts read and
the job event queue that the DMA takes.

Every cycle each class of the round robin (one per cluster and one for the
hosts) shows from flops whether its next packet can be sent. The round robin
makes at most one decision a cycle. It either chooses a packet of the class
it is visiting, places an idle slot for a fenced cluster, or moves to the
next class that has something to do. A choice takes the credit, the
reservation and, for a job packet, the DMA's packet in the same cycle, so
the next cycle's eligibility already sees them. Chosen packets and idle
slots wait in a two-entry queue in front of the streamer, which sends one
flit a cycle.

Inbound messages are reassembled in one register stage and decoded into a
message that reaches every cluster's state and both queues in the next
cycle. Credits are added, reservations are charged or given back, progress
timers are restarted, and every answer is queued in the queue of the packet
that it is charged to.

The unit is split into the modules listed below.

=======================  ===================================================================
Module                   Contents
=======================  ===================================================================
``hw_sched``             Unit top, host turn, class vectors, choice, interrupt events
``hw_sched_regs``        Register decode, timeouts, budget and weights, with the answer
                         register and write permission in ``hw_reg_answer``
``hw_sched_host``        Staging, commit check and pending packet of one host
``hw_sched_cluster``     Credits, outstanding commands, uncredited SCAN packets, host and
                         job candidates of one cluster
``hw_sched_fence``       Fence state, progress timers and job timer of one cluster
``hw_sched_job``         Job state of every cluster, admission, admitted cost, end events
``hw_sched_age``         Age matrix, used for the ready jobs and for the end events
``hw_sched_drr``         Deficit round robin over the classes
``hw_sched_pace``        SCAN flits held by the controller NI, its rate, idle slot length
``hw_sched_stream``      Choice queue, DMA flit buffer and streamer with a registered flit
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
``rx_ready_o``       out   logic [3:0]                        CTRL high from the first cycle after reset
``rx_flit_i``        in    ``pkt_flit_t`` [3:0]               Inbound flit
``ni_scan_sent_i``   in    logic                              The controller NI sent a SCAN flit into the mesh
                                                              (its link output valid with VNET SCAN)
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
``take_valid_o``     out   logic                              Take the next packet of ``take_cluster_o``
``take_cluster_o``   out   logic [3:0]                        Cluster of the take
``dma_valid_i``      in    logic                              Flit of a taken packet
``dma_ready_o``      out   logic                              Flit taken, from the buffer's fill level
``dma_flit_i``       in    ``pkt_flit_t``                     Flit, packets whole in take order
``event_valid_o``    out   logic                              Job event waiting, from the queue count
``event_ready_i``    in    logic                              DMA takes the job event
``event_o``          out   ``job_event_t``                    Oldest job event
``irq_event_o``      out   logic [7:0]                        Bit 0 level, bits 1 and 3 pulses (section 3.3)
===================  ====  =================================  =================================================

Only the CTRL and SCAN entries of ``tx_valid_o`` are ever set. Only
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
  in bits [3:0] of ``HOST_WEIGHT`` or ``CL_WEIGHT``, and a ``CL_CTRL`` write
  with both bits set or with the release bit to a cluster that is not
  FENCED.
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
commit from the head's ``mtype`` and the VNET, as listed below.

=======  ==================  ========  ===========
VNET     Head type           Unit      Reserved
=======  ==================  ========  ===========
CTRL     ``MBIST_RUN``       MBIST     9
CTRL     ``LRC_CMD``         LRC       1
CTRL     any other type      REGS      1
SCAN     ``SCAN_SETUP``      SCAN      1
SCAN     any other type      SCAN      8
=======  ==================  ========  ===========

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
packet, the host after the one last chosen goes first.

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
in which none of its packets is uncredited. Because the NI sends a packet's
credit behind its answers, every answer has then arrived. A job of a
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
eligible       ACTIVE, job ADMITTED, ``pkt_valid``, a SCAN credit, room in the job event
               queue for the packet's answers, and no host SCAN packet of the cluster
               uncredited / an eligible host candidate (section 4.4)
backlogged     Job ADMITTED, that is its last packet not yet taken / a host packet
               pending and not chosen
idle           Cluster DRAINING or FENCED / never
length         ``pkt_info.len`` / length of the host candidate
weight         ``CL_WEIGHT`` / ``HOST_WEIGHT``
=============  ==========================================================================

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

* Serve: the class at the position is eligible and its deficit is at least
  its packet's length, and the choice queue has a free entry. The packet is
  chosen and its length subtracted from the deficit. The position stays.
* Wait: the class could be served but the choice queue is full.
* Move: the position has no quantum added, or its class can no longer be
  served. The next class in index order, wrapping, that is eligible or idle
  becomes the position, with its quantum added. The class left keeps its
  deficit when it is backlogged and loses it otherwise. Every class passed on
  the way gets its quantum when backlogged and loses its deficit otherwise.
  When no class is eligible or idle, the position stays and nothing changes.

The search is one find-first over the classes above the position and one
over those at or below it, each built from parallel OR trees. A class that
is backlogged but waits for a packet, a credit or room keeps at most 8
flits of its deficit when its next quantum is added, so no deficit exceeds
its quantum plus 8 flits (143 flits at weight 15). Because every move costs
a cycle, a visit of a class that sends one 9-flit packet costs at most
three decisions, which the one-ahead choice queue hides.

6.3 Idle slots
--------------

When the position arrives at an idle cluster, the next decision places an
idle slot in the choice queue, as soon as the queue has a free entry, and
the cluster loses its deficit. The round robin then moves on. The slot
carries its length, computed in that cycle from the cluster's weight and
the average below. A weight written while traffic runs is used at the
class's next arrival.

A slot must keep the mesh idle for as long as the cluster's packets would
have taken, also while the mesh limits the rate at which the controller NI
sends. The NI holds up to two SCAN packets and sends a packet only once it
holds all of it, so flits that the streamer handed over before a slot
would still leave during it. ``hw_sched_pace`` therefore counts the SCAN
flits handed to the NI and not yet sent into the mesh (``ni_scan_sent_i``),
and measures the rate at which the NI sends them. Its figures are listed
below.

============================  ===============================================================
Item                          Value
============================  ===============================================================
Sample                        Cycles of a sending run, up to and including the cycle of
                              every ninth flit sent, saturating at 255
Sending run                   From a cycle in which the NI sends a SCAN flit to the first
                              cycle in which it holds none
Average ``A``                 Cycles per 9 flits, with 8 fraction bits, 9 after reset
Update on each sample         ``A = A - A/16 + sample/16`` (shifts, truncated)
Slot ``L`` at weight ``w``    ``w * A`` rounded to whole cycles, less 9
============================  ===============================================================

Because the quantum is 9 flits for each unit of weight, ``w * A`` is the
quantum times the average cycles per flit, and the 9 cycles taken off are
the time in which the next packet enters the NI. The average never falls
below 9, so ``L`` is never negative. The cycles in which an empty NI fills
with its next packet lie outside every sending run and are left out of the
sample, because ``L`` already takes them off.

While a slot is at the head of the choice queue the streamer sends nothing.
The slot starts in the first cycle in which the streamer's output register
is empty and the NI holds no SCAN flit, and the next packet's head is handed
to the NI ``L`` cycles later (2 cycles later when ``L`` is below 2). The
NI sends that packet once its tail is in, so the injection link stays idle
for about ``L + 10`` cycles.

7. Injection
============

7.1 Choices and takes
---------------------

A choice is a host packet, a job packet or an idle slot, and enters a
``hw_fifo`` of 2 entries: the one being streamed and the next. The round
robin chooses only while that queue has a free entry, which is a flop
output. A job packet is taken from the DMA in the cycle of its choice
(``take_valid_o`` with the cluster), so at most two taken packets are not
yet fully streamed. The choice of a job packet spends the cluster's SCAN
credit, pushes an entry marked as a job packet into the cluster's window of
uncredited SCAN packets, and reserves ``pkt_info.answers`` entries of the job
event queue, or 1 entry for a one-flit ``SCAN_SETUP``.

7.2 Streamer
------------

The streamer loads its registered output flit whenever it is empty or the
NI takes it. A host packet's flits come from the host's pending payload. A
job packet's flits come from a ``hw_fifo`` of 2 flits that takes the DMA's
flits whenever it is not full, so ``dma_ready_o`` depends on no link input
and the DMA can present the next packet's head while the current one is
still streamed. The head and tail bits sent are those of the flit count of
the choice, and an assertion checks them against the DMA's. When the DMA
presents each head no later than the cycle after the previous packet's tail
was taken and no later than the second cycle after the take, back-to-back
job packets leave at one flit a cycle. After a one-flit ``SCAN_SETUP`` the
next packet's head can come up to two cycles late, which leaves at most two
idle cycles per job.

8. Answers
==========

8.1 Decode
----------

The sink takes one flit per cycle. A message is decoded when its tail
arrives. The cluster is ``y * MeshX + x`` of the head's ``src``, which must
be a cluster endpoint of the build. The effect of each message type is
listed below.

=================  ================================================================
Type               Effect
=================  ================================================================
``CREDIT``         CTRL and SCAN credits added, one uncredited SCAN packet closed
                   for each SCAN credit. Not queued.
``HEARTBEAT``      Restarts the progress timer of the unit in fields [1:0]. Not
                   queued.
``SCAN_RESULT``    Charged to the cluster's uncredited SCAN packets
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
counted in ``SCHED_STATUS[23:16]``. Neither raises an interrupt, and the
inbound stream is never held. The job event queue takes only answers with a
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
the choice queue and are streamed whole, because the streamer does not look
at the fence state.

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
``HEARTBEAT`` naming the unit and, for the scan host, on a ``CREDIT`` with
SCAN credits. It expires while it counts and its value is at or above
``PROGRESS_TIMEOUT``. The job timer counts while the cluster's job is
ADMITTED or ENDING and expires likewise against ``JOB_TIMEOUT``. With a
timeout of ``T``, a unit that stops answering right after its last answer
makes the cluster DRAINING ``T + 3`` cycles after the cycle in which the
NI handed that answer's tail to the scheduler.

10. Assertions
==============

The concurrent assertions of the unit are listed below. They are written
with the project's assertion macros and run in every simulation.

=============================  ====================================================================
Module                         Properties
=============================  ====================================================================
``hw_sched``                   Host choice eligible and fits, one cluster matches an answer, one
                               take per choice, takes only of offered packets of ACTIVE clusters
                               with an admitted job, idle slots only for non-ACTIVE clusters,
                               ``fence_o`` matches the state, queue level on interrupt bit 0
``hw_sched_regs``              One register selected, writes by the owner, one commit at a time,
                               legal timeout and weight, one control a write, answer known
``hw_sched_host``              Chosen only when offered, sent only when chosen, one pending
                               packet, pending length and VNET legal, no write after the lock left
``hw_sched_cluster``           Credits within 0 to 4, spent only when held, SCAN credits plus
                               uncredited packets equal 4, one command per unit, entries left at
                               most 9 and zero when idle, credits close only uncredited packets,
                               one grant a cycle, nothing chosen for a DRAINING cluster, window
                               never mixes host and job packets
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
``hw_sched_drr``               One position, a served packet fits its deficit, eligible and a free
                               entry, targets are stops and passed classes are not, deficit bound,
                               quantum plus 8 flits on arrival, weights not zero
``hw_sched_pace``              A flit sent only while one is held, a sending run only while one
                               is held, at most 19 flits held (two packets and the NI's link
                               register), average at least 9 cycles per 9 flits, weight and slot
                               length not zero
``hw_sched_stream``            Handshake on every VNET and on the DMA flits, pushes legal and only
                               into a free entry, at most two takes open, DMA flits only of taken
                               packets with matching head and tail, whole packets
``hw_sched_sink``              Handshake on CTRL, no traffic on other VNETs, heads and tails in
                               order, ready held high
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

11.4 Formal proofs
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

12. Known limits
================

The tests that switch a cluster's power off and on again while it keeps
working (``repair_power_request``, ``repair_power_shift`` and
``repair_mbist_abort``) expect the cluster to run commands again after power
returns. The cluster is FENCED by the fall and stays so until a release is
written (Interface Specification, section 10.5), so these tests fail until
they release the fence and clear interrupt bit 1 after power-up. They were
not run with this version.

The rule of section 6.3 assumes that the NI sends at its measured rate as
soon as it holds a whole packet again. An NI that sends two SCAN packets at
once on its two VCs loses that overlap after each slot, and the slot does
not make up for it.
