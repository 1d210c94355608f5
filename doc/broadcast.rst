============================
Haworth-PSN Scan Broadcast
============================

1. Design
=========

The clusters are identical, so one scan pattern can serve many of them. A
group job sends each of its SCAN packets once on the controller's injection
link, and the routers replicate it to every member of a group of clusters.
Each member's scan host shifts the same stimulus, compares its own responses
and sends its own results, as in a cluster job.

The scan broadcast is specified in this document and is not built in this
release. When it is built, the Interface Specification takes in its
registers, formats and contention outcomes, and the Scheduler, Pattern DMA,
Network Interface and Router documents take in their parts. Until then every
rule of the Interface Specification holds unchanged, and nothing in the RTL
or the software header refers to a group.

The broadcast adds one piece to each of four units, listed below.

=============  ====================================================================
Unit           Addition
=============  ====================================================================
hw_pdma        A group ring beside the cluster rings, group descriptors with a member
               mask, per-member results, a status write-back with three masks, and
               refill levels by class weight while a group job is admitted
hw_sched       The group class in the deficit round robin, the hold of the members'
               rings, admission with the cost of the live members, launches under the
               credits and answer room of every live member, member fences, and a
               flush line to each member's NI
hw_ni          Multicast heads from the controller, multicast packets taken by the
               members, and SCAN credits of group packets returned in pairs or flushed
hw_rtr         Multicast on the SCAN network, with a branch mask in the input VC and
               one VC, credit count and free-VC queue entry per branch
=============  ====================================================================

Only the controller sends multicast packets, and only on the SCAN network.
Unicast traffic, the CTRL, REQ and RSP networks and every existing register
are unchanged. A cluster that is not a member of a running group keeps its
own ring and its own turns.

Besides these additions, two rules of the Interface Specification change
when the broadcast is built. The link rule of section 5.3 there, by which a
head's lookahead port is its XY route and its ``la_port`` holds the same
value, does not hold for a multicast head, which carries ``PORT_MULTI`` in
its lookahead and a branch set in ``la_port`` (sections 2.4 and 6.1). The
refill rule of section 14.3 there keeps each list at a level set by its
class's weight while a group job is admitted (section 3.2).

2. Group jobs
=============

2.1 Life of a group job
-----------------------

The group ring holds one group job at a time in the scheduler. A group job
passes through the states listed below.

============  ========================================================================
State         Meaning
============  ========================================================================
Gathering     Fetched and well formed. Each member's ring is held once its ring
              engine is idle, and no further job of that ring is fetched.
Ready         Every member that is ACTIVE is held with all 4 SCAN credits home. The
              job waits for admission.
Admitted      Its cost is counted against the budget and its packets may be sent
Ending        No further packet will be sent, waiting for credits and answers
Holding       Ended because its last live member was fenced. The group class keeps
              its weight as idle slots until every member fenced in the job has been
              released.
============  ========================================================================

A member is held from the first cycle in which its ring engine is idle after
the group descriptor was found well formed. A job of the member that was
fetched, ready or admitted before then runs to its end first. A held member
takes no turn of its own in the round robin, fenced or not, and its ring
fetches no descriptor. The live mask of the job is the set of members that
are ACTIVE in the cycle of admission. Members that are DRAINING or FENCED at
admission end their part at once with status FENCED (section 4.5).

A held member that is FENCED can be released through ``CL_CTRL`` at any
time. A release that takes effect while the group is gathering or ready
leaves the member held. The member is ACTIVE from the next cycle, so it
takes part in readiness, adds its cost (section 4.1) and is live if it is
still ACTIVE at admission. A release never takes effect in the cycle of
admission, nor while a member fenced event of the member waits in the job
event queue (section 2.5). A release that takes effect after admission
leaves the member out of the running group. It leaves the hold in the cycle
in which the release takes effect and returns to its own ring.

After a normal end every member is released from the hold in the cycle in
which the job ends, and each ring engine fetches its next descriptor as
usual. A member that was fenced during the job is then an ordinary FENCED
cluster, which places its own idle runs until the host releases it. After a
Holding end the members stay held until each is released through
``CL_CTRL``, and each member returns to its own ring in the cycle in which
its release takes effect. A released member never rejoins a running group.

2.2 Group descriptor
--------------------

A group descriptor is eight 32-bit little-endian words, like a cluster
descriptor. Words 0 to 3 are those of a cluster descriptor (Interface
Specification, section 14.2), and the cost in word 3 is the cost of one
member. The DMA reads words 0 to 7 in two beats and writes words 4, 5 and 7
when the job ends. The words are listed below.

======  ===========  ==================================================================
Word    Name         Contents
======  ===========  ==================================================================
0       ``addr``     Byte address of the pattern data, 64-byte aligned
1       ``length``   Length of the pattern data in bytes
2       ``setup``    Chain set-up, as ``scan_setup_fields_t``
3       ``ctrl``     [11:0] shift-power cost of one member, [16] interrupt at the end,
                     [17] stop the group ring after this job, other bits zero
4       ``status``   Written at the end: [2:0] ``status_e``, [7] done, [15:8] cause,
                     [31:16] failing patterns of all members together, saturating
5       ``masks``    Written at the end: [15:0] members that passed, [31:16] members
                     that failed
6       ``members``  [15:0] member mask, bit ``c`` for cluster ``c``, [31:16] zero
7       ``fenced``   Written at the end: [15:0] members fenced, [31:16] members that
                     received other than ``N`` results
======  ===========  ==================================================================

The status write is one beat at ``descriptor + 16`` with strobe 0xF0FF, which
writes words 4, 5 and 7 and leaves word 6 as software wrote it.

A group descriptor is malformed when a rule of the cluster descriptor is
broken, or when any of the following holds.

* The member mask is zero or names a cluster outside the build.
* Bits [31:16] of word 6 are not zero.
* The member count times ``B`` is above 16, where ``B`` is the most answers
  that one ``SCAN_DATA`` packet of the job can cause at one member
  (section 2.3).

A malformed group descriptor is ended with status ERROR and cause MALFORMED,
with words 5 and 7 zero, without any data read and without reaching the
scheduler. No ring is held for it.

2.3 Answers per packet
----------------------

A packet of a group job reserves answer entries of the job event queue for
each live member. The ``SCAN_SETUP`` reserves 1 entry per member. A
``SCAN_DATA`` packet of a run with ``L`` of 8 or more ends at most one
window, and the DMA gives its exact count. The packet that holds slices
``8j`` to ``8j + 7`` gives 1 when it holds the last slice ``(k + 1) * L - 1``
of a window ``k`` of 1 to ``N``, and 0 otherwise, since window 0 gives no
result. For ``L`` below 8 the DMA gives the bound ``1 + floor(7 / L)``, as
for a cluster job. ``B`` is therefore 1 for ``L`` of 8 or more and
``1 + floor(7 / L)`` below that, and the longest group that each chain
length allows is given below.

==============  =====  ==================
``L``           ``B``  Members at most
==============  =====  ==================
1               8      2
2               4      4
3               3      5
4 to 7          2      8
8 or more       1      16
==============  =====  ==================

The bound keeps two launches within the 32 answer entries, so a group never
waits for room that cannot free. Exact counts are needed for the rate,
because with one entry reserved per packet and member a group of 16 could
have only two launches uncredited at any time.

2.4 Multicast head
------------------

A group packet has a multicast head. It is an ordinary head (Interface
Specification, section 5.1) with the fields listed below.

=========  ===============  ===============================================================
Bits       Field            Value in a multicast head
=========  ===============  ===============================================================
[63:58]    ``dst``          ``(0, 0, EP_NONE)``, which marks the head as multicast
[57:52]    ``src``          ``(0, 0, EP_CTRL)``
[51:47]    ``mtype``        ``SCAN_SETUP`` or ``SCAN_DATA``
[46:43]    ``len``          Packet length in flits
[42:35]    ``tag``          Ring index of the group descriptor
[34:32]    ``la_port``      Branch set at the receiving router: [32] LOCAL, [33] NORTH,
                            [34] EAST
[15:0]     ``live``         Live mask at the packet's choice
[16]       ``credit_req``   Return the credits held for earlier group packets with this
                            packet's credit (section 5.3)
[31:17]    zero
=========  ===============  ===============================================================

The live mask takes the place of the destination and fills the head's
fields, so a group ``SCAN_SETUP`` has two flits. Its tail carries the
descriptor's ``setup`` word in bits [31:0] and zero above. A ``SCAN_DATA``
multicast packet carries its slices in its body and tail flits as a unicast
one does. Every flit of a multicast packet is announced by a lookahead whose
``port`` field is ``PORT_MULTI`` (7), a value that ``port_e`` does not use.

2.5 Job events and log records
------------------------------

The job event queue of the scheduler gains one end entry for the group, so
it holds 32 answer entries, one end entry per cluster and one for the group.
``job_event_t`` gains a ``group`` bit. An answer to a group packet is queued
with ``group`` set and the member in ``cluster``. The scheduler queues two
kinds of group end events, listed below.

===================  ==========================================  =================
Event                When                                        Entry
===================  ==========================================  =================
Member fenced        A member is not live at admission, or a     The member's own
                     live member reaches FENCED during the job   end entry
Group end            The job ends, with its status and cause     The group entry
===================  ==========================================  =================

A held member has no job of its own, so its end entry is free. A member
fenced event stays in that entry until the DMA takes it, and the member's
release waits for that (section 2.1), so the entry is free again before the
member can have a job of its own. Member fenced events of one cycle are
queued in order of cluster index, ahead of a group end of the same cycle.
A group that ends before admission queues no member fenced event.

A log record of a group job is a ``pdma_log_t`` with the failing member in
word 0 bits [3:0], bit 4 of word 0 set to mark a group job, the group ring's
index in bits [15:8] and the group descriptor's ``addr`` in word 2. Bit 4 is
zero in every record of a cluster job.

3. Pattern DMA
==============

3.1 Group ring
--------------

The group ring works like a cluster ring (Interface Specification, section
14.1) with its own ring engine and the registers ``GROUP_BASE``,
``GROUP_SIZE``, ``GROUP_TAIL`` and ``GROUP_CTRL`` (section 7.1). The engine
fetches the descriptor at the head while the ring is enabled, not stopped,
the head differs from the tail and no earlier group job is in progress (section
7.1). The descriptor read is one INCR burst of 2 beats. The engine advances
the head after the job's status has been written.

A well-formed group descriptor is offered to the scheduler with its member
mask and its per-member cost. The DMA holds each member's ring engine from
its first idle cycle, shows the held mask to the scheduler and raises
``grp_job_valid`` once every member is held. The scheduler decides readiness
from the held mask, the fence states and the credits.

3.2 Pattern streaming
---------------------

An admitted group job streams its pattern data as a cluster job does. Its
slots form one more list in the staging buffer, refilled by the levels of
the Pattern DMA document, section 5.3, up to 16 slots, and each 64-byte slot
becomes one ``SCAN_DATA`` packet. The pattern is read once, whatever the
number of members.

The DMA gives each packet's head with ``dst = (0, 0, EP_NONE)``, its ``tag``,
its length, its answer count per member and its last flag. The scheduler
writes the live mask and ``credit_req`` into the head as it streams the
packet (section 4.4), and the controller NI writes the branch set at router
(0,0) (section 5.1). The ``SCAN_SETUP`` is offered from the cycle after
admission as two flits with answer count 1.

While a group job is admitted, level 1 of the refill serves each list below
the weight of its class, capped at 4, instead of below 4. The scheduler
gives these levels on ``refill_level`` (section 8). Levels 2 and 3 are
unchanged. With the group admitted, 9 or more lists can share the 32 slots,
and 4 slots each would not fit. The sharing target of section 9.4 (8
clusters at weights 1 to 4 and the group at 4) needs 20 slots for the
clusters and 4 for the group, 24 in all. Once the buffer has filled, every
list holds at least its level, and level 2 replaces each take with the next
free slot. A class of weight ``w`` therefore starts each turn with ``w``
packets landed, because the read issued at each take lands about 110 cycles
later and the class's next turn comes a round later (24 slots, 312 cycles
at ``S = 13``). This holds while the levels of the admitted classes add up
to 32 slots or fewer and every round is longer than 110 cycles.

3.3 Results and status
----------------------

The DMA counts results and failing results per member in the group's own
state, beside the ring engines, from admission until the status write. The
counts have the widths and saturation of a cluster job's counts. The DMA
also keeps a fenced flag per member there, set when it takes the member's
fenced event. A member released during the job can therefore run a cluster
job of its own before the group ends, and the two never share a count. An
answer with ``group`` set is counted in the group's state, and any other in
the ring engine of its cluster. Every failing ``SCAN_RESULT`` of a group job
is written to the log as in the Interface Specification, section 14.4, with
the record of section 2.5. A ``COMPL`` of unit SCAN with status ERROR
records SCAN_ERROR for the job unless it is the first answer of that member,
which answers the member's ``SCAN_SETUP``.

At the group end event the DMA forms the masks and the status as listed
below, waits for every log write of the job to be answered, and writes words
4, 5 and 7. For a job that was admitted, members are judged in the order of
the table, and each member falls in exactly one of the four masks.

=====================================================  ============================
Member                                                 Mask
=====================================================  ============================
Member fenced event received                           ``fenced``
Results received other than ``N``                      word 7 [31:16] (error)
A failing result received                              ``masks`` [31:16] (failed)
Otherwise                                              ``masks`` [15:0] (passed)
=====================================================  ============================

The status is decided in the order below.

=====  ==============================================================  ======  ===========
Order  Condition                                                       Status  Cause
=====  ==============================================================  ======  ===========
0      The job ended before admission                                  From    From
                                                                       event   event
1      An error was recorded for the job (AXI or SCAN_ERROR)           ERROR   first error
2      Every member is fenced                                          FENCED  NONE
3      A member received other than ``N`` results                      ERROR   RESULTS
4      A member failed                                                 FAIL    NONE
5      Otherwise                                                       OK      NONE
=====  ==============================================================  ======  ===========

A group job that ends before admission takes its status and cause from the
group end event, which gives FENCED when no member was ACTIVE and ERROR
OVER_BUDGET when its cost was above the budget (section 4.1). Its members
are not judged. Word 5 and word 7 bits [31:16] are zero, and word 7 bits
[15:0] hold the member mask for FENCED and zero for OVER_BUDGET.

A group job with some members fenced and the others passing ends OK, and
software reads the fenced mask in word 7. Interrupt bits 4 and 5
follow the rules of the Interface Specification, section 14.5. An error end
or the stop bit stops the group ring, and the cluster rings go on.

3.4 Errors
----------

An AXI error on a group data read stops the job as ``job_stop`` does for a
cluster job. No further read is issued, the staged slots are freed, a packet
already taken is streamed whole, and the job ends through Ending with status
ERROR. The flush line of section 5.3 brings back the credits that the
members' NIs hold for pairing, so the job's last packet needs no
``credit_req``. An AXI error on a group log write or status write is handled
as for a cluster ring, and the status write error is shown in
``GROUP_CTRL[24]``.

4. Scheduler
============

4.1 Readiness and admission
---------------------------

A gathering group becomes ready in the first cycle in which every member
that is ACTIVE is held and has all 4 SCAN credits home. A held member that
is DRAINING or FENCED does not delay readiness. A host SCAN packet that was
sent to a member and is not yet credited holds one of its credits, so
readiness waits for it as a cluster job's ``SCAN_SETUP`` does. A host SCAN
packet that is still pending for a held member is not chosen until the
member leaves the hold (section 4.2), and it does not delay readiness. When
every member is held and none is ACTIVE, the group ends at once with status
FENCED, and every member is released from the hold.

The cost of a group is its per-member cost times the number of its members
that are ACTIVE, recomputed in every cycle while the group is ready. Ready
jobs, the group among them, are admitted oldest first as in the Interface
Specification, section 10.2. A group that becomes ready in the same cycle as
cluster jobs counts as younger than all of them.

A ready group whose cost is above ``POWER_BUDGET`` in a cycle ends in the
next cycle with status ERROR and cause OVER_BUDGET, and its members are
released from the hold in that cycle. The check is made in every cycle
while the group is ready, and not only when it becomes ready and after a
budget write as for a cluster job, because the cost of a waiting group can
rise. A held member that is released before admission becomes ACTIVE and
adds its cost (section 2.1). A group that can never fit therefore never
blocks a younger job.

At admission the live mask is set to the members that are ACTIVE in that
cycle, and the admitted cost grows by the per-member cost times the live
count. When a member reaches FENCED during the job, its per-member cost is
released in that cycle. The rest is released when the job ends.

4.2 Group class
---------------

The group is one more class of the deficit round robin, after the clusters
and before the host class, with the weight ``GROUP_WEIGHT`` and a quantum of
9 flits for each unit of weight. It presents the signals of the Scheduler
document, section 6.1, as listed below.

=============  ==========================================================================
Signal         Group class
=============  ==========================================================================
eligible       Job Admitted, ``grp_pkt_valid``, a SCAN credit at every live member, and
               the packet's answer count times the live count in answer entries of the
               job event queue, neither queued nor reserved
held           Job Admitted and ``grp_pkt_valid``, but a live member without a SCAN
               credit or too few answer entries
backlogged     Job Admitted, that is its last packet not yet taken
idle           Holding
length         ``grp_pkt_info.len``
weight         ``GROUP_WEIGHT``
room           A free entry in the SCAN queue
=============  ==========================================================================

A cluster that is held by the group is neither eligible, held nor idle in
its own class, whatever its fence state. A host SCAN candidate whose cluster
is held is neither eligible nor held. This is checked in the cycle of use,
as for a DRAINING cluster (Scheduler, section 4.4), because the hold starts
without a host choice.

A group choice spends one SCAN credit of every live member, pushes one entry
into every live member's window of uncredited SCAN packets, marked as a job
packet with the packet's ``credit_req``, and reserves the packet's answer
count in each of those entries. Each packet takes one slot.

A held group keeps its turn, as any held class does (Scheduler, section
6.2). Each slot that it cannot fill becomes a held slot charged 9 flits to
its deficit, so a turn of weight ``w`` takes ``w`` slots whether the group
is credit-bound or not. The group's held slot needs one condition more than
a cluster's. Besides a deficit of at least 9 flits, room and an empty SCAN
queue, the next slot must start 4 or fewer cycles after the decision.
Until then the round robin waits at the group. A credit or answer entry
that arrives up to 4 cycles before a slot starts therefore still fills that
slot with a packet, which is the earliest launch that section 9.1 counts.
Without the condition, a run of held slots places each slot as soon as the
one before has left the queue, ``S - 1`` cycles ahead, and the credits that
arrive in between wait a whole slot more (section 9.2). A group without a
packet ready in the DMA is neither eligible nor held and is passed.

4.3 Turns of held members
-------------------------

A member that is held takes no turn of its own in the round, so a fenced
member never places an idle run of its own beside the group's share. When
the last live member reaches FENCED, the job ends with status FENCED and its
masks (section 3.3), and the group enters Holding. In Holding the group class
places an idle run of ``GROUP_WEIGHT`` slots at each arrival, so the other
classes keep their rates. Holding ends, and the group ring may fetch again,
in the first cycle in which no member of the ended job is still FENCED and
held.

4.4 Packet stream
-----------------

As the streamer loads a group packet's head into the lane's output register,
it writes the live mask of the choice into bits [15:0] and ``credit_req``
into bit 16, and leaves ``la_port`` as the DMA gave it (zero). The
controller NI computes the branch set at router (0,0) (section 5.1). The
scheduler sets ``credit_req`` on every packet of the job whose index,
counted from 0 at the ``SCAN_SETUP``, is odd, and on the job's last packet.
Credits of a group therefore come back in pairs, and a job's last packet
brings back every credit still held.

A job that the DMA stops (section 3.4) enters Ending without its last
packet, and the packet sent last may have an even index. While the group job
is in Ending, the scheduler drives ``grp_flush_o[c]`` high for every live
member ``c``, so that each member's NI returns its held credits (section
5.3). The line is driven from a flop, rises in the cycle after the job
enters Ending, and falls in the cycle after the job ends. After a normal
end it changes nothing, because the last packet carries ``credit_req``.

4.5 Member fences
-----------------

Member fences follow the fence state machine of the Interface Specification,
section 10.5. A member whose synchronized ``pwr_ok_i`` is low while it is
held by a group in any state is fenced with cause power, as a cluster with a
job is. The group job has its own job timer from admission, and its expiry
fences every live member with cause job timer when it reaches
``JOB_TIMEOUT``, as a cluster job's timer does.

A member that enters DRAINING leaves the live mask from the next choice. A
packet chosen in an earlier cycle keeps the mask of its choice, is launched
and sent whole, and is sunk by the member's NI, which returns its credit. The
member reaches FENCED when its credits are home and no command is
outstanding, and the scheduler then queues its member fenced event, releases
its per-member cost and raises interrupt bit 1. The other members go on.

4.6 Progress timers
-------------------

The scan progress timer of a member follows the Interface Specification,
section 10.5, with one more case in which it does not count. It stops while
the group job is Admitted and the member's only uncredited SCAN packet is a
group packet without ``credit_req``. The member's NI holds that packet's
credit until the next group packet with ``credit_req`` is processed, so the
member is waiting on the group and not stalled. The timer counts again from
zero when the next group packet is chosen. In Ending the rule does not
apply, because the flush line makes every held credit due.

While the group waits for one member's credits, every other live member has
all its SCAN credits home or holds only such a packet, because all members
receive the same packets and the pairs of section 4.4 align with the window
of 4 credits. Their timers therefore do not count, and a member that stops
is the only one fenced. A member that stops while its only uncredited packet
lacks ``credit_req`` is found one timeout after the next group launch.
While the DMA keeps the group's packets ready and the credits come back in
time, a turn of weight ``w`` launches ``w`` packets. The first turn starts
at the ``SCAN_SETUP``, so a turn ends on a packet without ``credit_req``
only when ``GROUP_WEIGHT`` is odd or the turn holds held slots.

5. Network interface
====================

5.1 Controller side
-------------------

The controller NI recognizes a multicast head by ``dst = (0, 0, EP_NONE)``
on its SCAN stream. For such a packet it sends ``PORT_MULTI`` in the
lookahead of every flit and writes into the head's ``la_port`` the branch set
at router (0,0) for a packet arriving from the controller port (section 6.1).
Multicast packets use the two SCAN packet buffers and the two open SCAN
packets of the Network Interface document, section 5.3, without change. Two
open packets may be a group packet and a unicast packet, or two group
packets, and they leave in the order in which they were handed over.

5.2 Cluster side
----------------

A cluster NI takes a multicast packet into its SCAN VC buffers and queue like
a unicast one, with one SCAN credit per packet. When its head reaches the
front of the SCAN queue the sink decides as for a unicast packet. A fenced
cluster sinks the packet whole and returns its credit at the tail.
Otherwise the packet is delivered to the scan host as a unicast packet with
the head rewritten as listed below.

===============  ==============================================================
Field            Delivered value
===============  ==============================================================
``dst``          The cluster's own endpoint ``(x_i, y_i, EP_CLUSTER)``
``la_port``      Zero
``fields``       Zero for ``SCAN_DATA``. For a ``SCAN_SETUP``, bits [31:0] of
                 the tail, and the packet is delivered as one flit.
Other fields     As received
===============  ==============================================================

The scan host therefore sees ordinary packets. A group ``SCAN_SETUP`` sunk
under a fence is dropped with its tail. The NI asserts that a multicast head
names its own cluster in the live mask.

5.3 Credit return
-----------------

SCAN credits of group packets come back as counted messages, two packets to
a ``CREDIT`` in steady state. The NI holds the SCAN credit of a processed
group packet without ``credit_req``. When a group packet with
``credit_req`` is released by the scan host, its credit and every held one
become due together and leave in one ``CREDIT`` with their count in the
``scan`` field. A unicast packet's credit is returned by the rules of the
Interface Specification, section 7, and one that becomes due in the NI takes
any held group credit with it. While the cluster is fenced every held credit
is due at once, and a sunk packet's credit is due at its tail whatever its
``credit_req``.

The scan host sets ``credit`` in the last ``SCAN_RESULT`` of a group packet
as it does for any other packet, because it sees ordinary packets (section
5.2). For a group packet the NI clears that field as it takes the message
and counts the packet as released, so every group credit is held or made
due by the rules above and leaves in a ``CREDIT``.

One message per packet was not chosen, because the controller's inbound
link cannot carry it for a large group (section 9.3). The controller's CTRL
input takes at most 2 one-flit messages every 5 cycles, and every message a
cluster sends to the controller is one flit except ``MBIST_FAIL``. A group of
16 with one ``CREDIT`` per packet and member would need 40 cycles a launch
for its credits alone, against the 26 of the rate target at ``S = 13``. With
pairs it needs 20. A pair costs each first packet of a pair one launch
interval more in its credit loop, which section 9.2 counts.

In a job that runs to its last packet, the pairing never waits for a launch
that cannot come. The window of 4 credits is even, pairs start at even
packet indices, and a job's last packet has ``credit_req``, so a member with
no SCAN credit left always holds a packet with ``credit_req`` among its
uncredited ones. In a job that the DMA stops, the last packet sent may have
an even index and lack ``credit_req``. For this case the NI gains the input
listed below.

===============  ===  ======  ===================================================================
Port             Dir  Type    Description
===============  ===  ======  ===================================================================
``grp_flush_i``  in   logic   Group flush from the scheduler (``grp_flush_o[c]``). While it is
                              high, every held group credit is due at once and every group
                              packet is treated as carrying ``credit_req``.
===============  ===  ======  ===================================================================

The line is high only while a group job that the NI's cluster belongs to is
in Ending (section 4.4), so a stopped job gets back every credit and ends.

6. Router
=========

6.1 Branch set
--------------

A multicast packet follows a tree of XY routes from router (0,0). At router
``(x, y)`` its branch set is chosen from the live mask ``m`` by the rules
below, where member ``(x', y')`` is cluster ``y' * MeshX + x'``.

=========================  ========================================================
Arriving from              Branches
=========================  ========================================================
WEST, or the controller    EAST if a member has ``x' > x`` (any row). NORTH if a
port at (0,0)              member has ``x' = x`` and ``y' > y``. LOCAL if ``(x, y)``
                           is a member.
SOUTH                      NORTH if a member has ``x' = x`` and ``y' > y``. LOCAL if
                           ``(x, y)`` is a member.
=========================  ========================================================

A multicast packet arrives only from the west in row 0 (or from the
controller at (0,0)) and from the south elsewhere, and every branch is the
tail of an XY route from (0,0). A branch is sent only towards a router that
has a member at or beyond it, so no branch set is empty.

Each router computes the branch set of the next router for each of its own
branches in the buffer-write cycle of the head, from the live mask in the
buffered head and the coordinates of the neighbour behind that branch, and
writes it into the head's ``la_port`` as the head is granted that branch. The
first router takes it from the controller NI. A router sends ``la_port = 0``
to an endpoint, as today.

6.2 Buffering
-------------

A multicast flit is always buffered. A lookahead with ``PORT_MULTI`` is never
eligible for bypass, so it loses in cycle 0, the VC counts as occupied, and
every flit of the packet takes buffer write, switch allocation, switch
traversal and link traversal. At zero load a multicast flit spends 4 cycles
per hop. In the buffer-write cycle of the head the input VC loads the branch
set from ``la_port`` as the packet's branch mask, and the next-router branch
sets of section 6.1.

6.3 Switch allocation
---------------------

The input stage offers a multicast VC as it offers a unicast one, with one
request to each output still in the flit's remaining mask. A head's request
at an output is offered only when the free-VC queue of SCAN at that output
is not empty, and a body or tail's request only when that branch's
downstream VC has a credit. A multicast VC none of whose remaining branches
can go is not offered, and the input serves its other VCs meanwhile. The
input presents the requests of one VC in a cycle, and the output arbiters
grant them independently in their own rotations. The crossbar drives one
input onto every output that granted it in the cycle.

Each grant clears its output's bit from the flit's remaining mask, and a
request that loses is kept for the next cycle, as a buffered request is. The
flit leaves the buffer, and its credit is set for the upstream router, only
in the cycle in which its remaining mask becomes empty. The next flit of the
VC starts with the packet's full branch mask. Branches may therefore take
one flit in different cycles, but no branch takes a flit before every
branch has taken the one before it, and the packet moves at the pace of its
slowest branch.

6.4 VCs and credits per branch
------------------------------

Each branch is a packet of its own on its output link. At its head grant it
takes the head VC of the output's SCAN free-VC queue. It spends one credit
of that VC per flit, and at its tail grant it releases the VC, which returns
to the free-VC queue once all 4 credits are back, as for a unicast packet.
The input VC keeps one downstream VC per branch.

6.5 Order
---------

The older-head rule of the Router document, section 7, applies to each
branch. A multicast head may take a VC at output ``o`` only after every
older SCAN head of its input bound for ``o`` has won ``o``, whether that
head is unicast (route ``o``) or multicast (``o`` in its branch mask). A
younger unicast head bound for ``o`` waits in the same way for an older
multicast head's branch to ``o``, and a unicast SCAN lookahead bound for
``o`` is not eligible for bypass while such a head waits. The input keeps,
per SCAN VC, the branches whose head has been granted. Packets of the group
therefore reach every member in the order of their launches, and unicast and
multicast packets to one cluster keep the order in which the controller sent
them.

6.6 Deadlock
------------

SCAN traffic has one source and moves only east and then north. Every
member's NI holds every SCAN packet in flight to it under its end-to-end
credits, or sinks it when fenced, so every branch drains, and a fork waits
only for branches that are draining. Unicast traffic and its latency
targets are unchanged.

6.7 Assertions
--------------

The router gains the assertions listed below. They are bound into every
router of the mesh testbench. ``InLookaheadRoute_A`` of the Router document,
section 9, and every other check that compares a head's ``la_port`` or
lookahead port with the XY route of its ``dst`` leave out lookaheads with
``PORT_MULTI``, whose branch sets ``McBranchSetValid_A`` and
``McBranchSetRoute_A`` check instead. ``InBodyRouteKept_A`` holds unchanged,
because the body and tail lookaheads of a multicast packet carry
``PORT_MULTI`` as its head's does. The link checker of the Router document,
section 10, runs on every output link, where each branch is an ordinary
packet. Its port tracking follows ``PORT_MULTI`` for a multicast packet and
compares the receiver's branch mask with the head's ``la_port``.

=============================  ==================================================================
Assertion                      Checks
=============================  ==================================================================
``McLeaveMaskEmpty_A``         A multicast flit leaves its buffer, and its upstream credit is
                               set, only in the cycle in which its remaining mask becomes empty
``McBranchOnce_A``             No branch is granted a flit whose bit is already clear
``McOnlyScan_A``               ``PORT_MULTI`` is seen only on SCAN flits, from the west or the
                               controller port in row 0 and from the south elsewhere
``McNeverBypass_A``            No flit with ``PORT_MULTI`` is bypassed
``McBranchSetValid_A``         A branch set is not empty and names only LOCAL, NORTH and EAST
``McBranchSetRoute_A``         The branch set of a multicast head is the one that section 6.1
                               gives for its live mask, the router and the input it arrived on
``McBranchCredits_A``          Per branch, credits spent equal flits sent, and a branch sends
                               only with a credit
``McNoInterleave_A``           Flits of two packets never interleave within a VC, on any branch
``McOlderHeadFirst_A``         A head takes a VC at an output only after every older SCAN head of
                               its input bound for that output has won it
=============================  ==================================================================

7. Registers and interrupts
===========================

7.1 DMA registers
-----------------

The group ring's registers take free addresses of the DMA's window. They are
listed below. Writes need the lock, and the rules of ``RING_*`` in the
Interface Specification, section 14.7, hold for them.

==========  ======================  ====  ==================================================================
Address     Name                    Type  Contents
==========  ======================  ====  ==================================================================
0x640       ``GROUP_BASE``          RW    [31:5] group ring base, [4:0] zero. Refused while the ring is
                                          enabled or a group job is in progress.
0x644       ``GROUP_SIZE``          RW    [8:0] descriptors in the ring, 2 to 256. A write also sets head
                                          and tail to 0. Refused while enabled, while a job is in
                                          progress, or out of range.
0x648       ``GROUP_TAIL``          RW    [7:0] next descriptor that software writes. A value at or above
                                          ``GROUP_SIZE`` is refused.
0x64C       ``GROUP_CTRL``          RW    Write: [0] enable, [1] disable, [2] restart after a stop.
                                          Read: [7:0] head, [8] enabled, [9] stopped, [10] job in progress,
                                          [13:11] last end status, [23:16] last cause, [24] status write
                                          failed
==========  ======================  ====  ==================================================================

A group job is in progress from its descriptor read until its head advances,
or until Holding ends if that is later. ``PDMA_COUNTS`` and ``PDMA_JOBS``
count group jobs and their errors as they count cluster jobs.

7.2 Scheduler registers
-----------------------

The scheduler's group registers take free addresses of its window. They are
listed below, with the one field that the broadcast adds to an existing
register.

==========  ======================  ====  ==================================================================
Address     Name                    Type  Contents
==========  ======================  ====  ==================================================================
0x128       ``GROUP_WEIGHT``        RW    [3:0] weight of the group class, reset 1. A write of 0 is
                                          refused. An accepted write clears ``GROUP_SLOTS``.
0x12C       ``GROUP_STATUS``        RO    [15:0] live mask, [18:16] state (0 none, 1 gathering, 2 ready,
                                          3 admitted, 4 ending, 5 holding)
0x130       ``GROUP_MEMBERS``       RO    [15:0] clusters held by the group, [31:16] members fenced in the
                                          current or last group job
0x134       ``GROUP_SLOTS``         RO    [15:0] group packets launched, [31:16] idle slots of the group
                                          class (held slots and the runs of Holding), both saturating at
                                          65,535
0x400+4c    ``CL_STATUS[c]``        RO    Adds [13] held by the group
==========  ======================  ====  ==================================================================

A weight written while the group's traffic runs takes effect at the class's
next quantum or idle run. The group's held slots are also counted in the
scheduler's ``SLOT_IDLE`` (Scheduler, section 6.4). ``JOB_STATUS`` counts an
admitted group as one job and includes its admitted cost. ``CL_CTRL[c]``
shows the job state of a held member as none.

7.3 Interrupts
--------------

The broadcast adds no interrupt source. A group job's end pulses bit 4 or 5
by the rules of a cluster job, and every member fence raises bit 1 as a
cluster fence does. Bits 8 to 31 of ``IRQ_STATUS`` stay reserved.

8. Interface between the scheduler and the DMA
==============================================

The signals below are added beside those of the Interface Specification,
section 14.8. All are synchronous to ``clk_i``.

========================  ======  ========================  ==================================================
Signal                    From    Type                      Description
========================  ======  ========================  ==================================================
``grp_members``           DMA     logic [15:0]              Member mask of the fetched group job
``grp_held``              DMA     logic [15:0]              Members whose ring engine is held
``grp_job_valid``         DMA     logic                     Every member is held. Held until
                                                            ``grp_job_admit`` or the group end event
``grp_job_cost``          DMA     logic [11:0]              Per-member cost, stable while ``grp_members`` is
                                                            not zero
``grp_job_admit``         sched   logic                     One-cycle pulse: the group is admitted
``grp_release``           sched   logic [15:0]              One-cycle pulse per member released from the hold
``grp_job_stop``          DMA     logic                     One-cycle pulse: no further group packet (error)
``grp_pkt_valid``         DMA     logic                     The next group packet is ready
``grp_pkt_info``          DMA     ``pdma_pkt_t``            Its length, answers per member, and last flag
``take_group``            sched   logic                     With ``take_valid``: take the next group packet
``refill_level``          sched   logic [Clusters:0][2:0]   Level 1 of each list while a group job is
                                                            admitted: ``CL_WEIGHT[c]`` for cluster ``c``
                                                            and ``GROUP_WEIGHT`` at index ``Clusters``,
                                                            each capped at 4
========================  ======  ========================  ==================================================

The timing rules of section 14.8 for a cluster's packets hold for the group's.
``grp_members`` and ``grp_held`` are zero while no group job is in the
scheduler. The DMA releases a held ring engine only on ``grp_release``.

9. Rates
========

9.1 Credit loop
---------------

The credit loop of a group is that of its farthest live member, counted from
the launch of a packet (cycle 0, its head handed to the controller NI) to
the first launch that can spend the credit it returns. The hops below are
taken at zero load from the Router, Network Interface, Scan Host and
Scheduler documents, for a 9-flit packet to the 4x4 corner member at (3,3)
and to the 2x2 corner member at (1,1).

===================================================================  =========  =========
Step                                                                 4x4 (3,3)  2x2 (1,1)
===================================================================  =========  =========
Launch, head handed to the controller NI                             0          0
Tail handed (one flit a cycle)                                       8          8
NI grants the head (store and forward)                               9          9
Head on the WEST input of router (0,0)                               11         11
Head at the member NI, 4 cycles a buffered hop (7 and 3 routers)     39         23
Tail at the member NI (a buffered VC passes 4 flits in 6 cycles)     51         35
Tail on the scan host's stream                                       53         37
Last shift of the packet                                             54         38
Packet released by the scan host (last message taken)                58         42
``CREDIT`` on the member NI's link                                   62         46
``CREDIT`` at the controller NI, 2 cycles a bypassed hop             76         52
``CREDIT`` on the scheduler's stream                                 78         54
Credit counted in the member's state                                 80         56
Group packet chosen                                                  81         57
Earliest launch with that credit (head in the lane 4 cycles ahead)   85         61
===================================================================  =========  =========

The loop is therefore 85 cycles in the large build and 61 in the small
one. Each return hop that is buffered rather than bypassed adds 2 cycles, so
a return path buffered at every router gives 99 and 67.

9.2 Launch rate
---------------

Each member holds 4 SCAN credits. With a loop of ``P`` cycles and
``D = ceil(P / S)`` slots, a group that has the link to itself launches 4
packets in 4 slots and then fills held slots until its credits return. With
credits in pairs, the pair of packets ``k`` and ``k + 1`` returns ``D``
slots after the launch of ``k + 1``, so the group launches 4 packets every
``D + 1`` slots. With one credit per packet it would launch 4 every ``D``
slots. The rate target of section 9.4 needs 4 packets in 8 slots, that is
``D`` of at most 7 with pairs. The figures are given below. They do not
depend on ``GROUP_WEIGHT``, because a group of every cluster holds every
member's ring and no other class has slots to fill.

=====  ================  ========================  ========================  ============================
``S``  4x4, ``P = 85``   4x4, ``P = 99``           2x2, ``P = 61``           Target, 4x4 at zero load
=====  ================  ========================  ========================  ============================
11     4 in 9 slots      4 in 10 slots             4 in 7 slots              Missed
12     4 in 9 slots      4 in 10 slots             4 in 7 slots              Missed
13     4 in 8 slots      4 in 9 slots              4 in 6 slots              Met, 6 cycles of margin
14     4 in 8 slots      4 in 9 slots              4 in 6 slots              Met, 13 cycles of margin
15     4 in 7 slots      4 in 8 slots              4 in 6 slots              Met
=====  ================  ========================  ========================  ============================

A group of 16 at the reset slot length (``S = 13``) therefore meets the
target only while the credits of its farthest member lose no more than 6
cycles on the way back, and at ``S = 15`` with every return hop buffered.

The figures rely on the late held slot of section 4.2, which lets a credit
chosen 4 cycles before a slot start fill that slot. If held slots were
placed as soon as the SCAN queue is empty, each held slot after the first
of a run would be placed ``S - 1`` cycles before its slot, and a credit pair
that returns within those cycles would wait one slot more. A group of 16
alone at ``S = 13`` would then launch 4 packets in 9 slots with ``P = 85``
and 4 in 10 with ``P = 99``, and miss the target.

The answer room gives a second bound for short chains. A group of 16 at
``L = 8`` reserves 16 answer entries for every data
packet after the first, so at most 2 of its packets are uncredited, and it
launches at most 2 packets every ``D + 1`` slots, one every 52 cycles at
``S = 13``.

9.3 Controller inbound load
---------------------------

Every message from a cluster to the controller is one flit, except
``MBIST_FAIL``, and travels on CTRL into the controller NI through the WEST
output of router (0,0). A downstream VC is given to a new packet only when
all its credits are back. On this link a one-flit packet granted in cycle 0
reaches the NI in cycle 2, its credit is on the wire in cycle 4, and the VC
can be taken again in cycle 5, so the 2 CTRL VCs carry at most 2 one-flit
messages every 5 cycles (0.4 a cycle). The link from router (0,1) into
(0,0), which carries the messages of the 12 clusters above row 0, takes 2
one-flit messages every 6 cycles when they are buffered at (0,0).

Per launch, each live member sends half a ``CREDIT`` in pairs, its results,
and a ``HEARTBEAT`` every 512 shifts. A 9-flit data packet carries 8 shifts,
and in bypass mode ``8 / L`` results on average. The load of a group alone,
launching one packet every ``2S`` cycles at ``S = 13``, is given below.

===================  ==========  =============  ==================  =======================
Group                ``L``       Credits        Messages a launch   Messages a cycle
===================  ==========  =============  ==================  =======================
16 members           2,048       in pairs       8.3                 0.32 (80% of 0.4)
16 members           2,048       one a packet   16.3                0.63 (over 0.4)
16 members           8           in pairs       24.3                0.93 (over 0.4)
4 members (2x2)      2,048       in pairs       2.1                 0.08
===================  ==========  =============  ==================  =======================

A group of 16 at ``L = 8`` is held by the inbound link to one launch every
61 cycles, slower than the answer-room bound. In the sharing target of
section 9.4, the 8 unicast clusters (weights 1 to 4, 20 slots) and the group
of 8 at weight 4 make a round of 24 slots, 312 cycles at ``S = 13``. Its
credits take 16 ``CREDIT`` messages for the group's 32 credits in pairs and
at most 20 for the unicast packets, at most 0.12 messages a cycle before
results. A unicast packet whose last slice ends a window sends no
``CREDIT``, because its last result carries the credit (Interface
Specification, section 7).

9.4 Targets
-----------

The targets below are measured in the top-level testbench with the reference
model's scan scoreboard. Each prints the rates, the slot shares, the slip
count and the controller's inbound load in messages a cycle.

* Every member receives every group packet once and in launch order, and each
  member's results match the reference model for the defects planted in that
  member.
* A group of all 16 clusters of the large build, alone, with ``L = 2,048``
  and ``S = 13``, receives at least 8 payload flits every ``2S`` cycles at
  each member, measured over the data packets of a run after its first 8
  launches. It is run at ``GROUP_WEIGHT`` 1, 4 and 8, and each run prints
  the launches and the group's held slots.
* 8 unicast clusters (0 to 7) at weights 1, 2, 3, 4, 1, 2, 3, 4 and a group of
  clusters 8 to 15 at weight 4: every class's slot share is within 3% of its
  weight share over 200,000 cycles.
* A member that stops accepting, with the group's next turn a full round
  away, is fenced within 2,048 cycles, no other member is fenced, the other
  members finish with correct results, and the rates of clusters outside the
  group move by less than 2%.
* When the last live member is fenced, the job ends FENCED with its masks,
  the group's share stays as idle slots, and the other clusters' rates move
  by less than 2%.
* A group whose cost is above ``POWER_BUDGET`` when it becomes ready, and
  one whose budget is lowered below its cost while it waits, end ERROR
  OVER_BUDGET in the next cycle (section 4.1), and the younger ready jobs
  are then admitted.

The corner cases below are run as router or top-level tests, each with the
outcome that it must show.

=============================================  ==========================================================
Corner case                                    Outcome
=============================================  ==========================================================
One branch held on credits while another       The flit stays with the granted branch's bit clear, the
advances                                       waiting branch takes it when its credit returns, and the
                                               flit leaves the buffer only then (sections 6.3 and 10)
Two group packets open on both SCAN VCs        Both are sent whole, and every member receives them in
                                               launch order (sections 5.1 and 6.5)
A member powered off while group body flits    The member's NI sinks or delivers the packet to its tail,
hold its branch VC                             the other members receive it whole, and the member is
                                               fenced and leaves the branch sets (section 11.2)
An older unicast head and a multicast head     The unicast head wins the shared output first, and the
meeting at one fork                            multicast head's other branches may go meanwhile
                                               (sections 6.5 and 10)
=============================================  ==========================================================

10. Contention outcomes
=======================

Where two requests meet on one register or resource, the outcome is given
below.

=================================================  ===================================================
Case                                               Outcome
=================================================  ===================================================
Fence cause of a live member in the cycle of a     The member is still live for that choice. The
group choice                                       packet is sent whole and sunk by its NI
Member enters DRAINING in the cycle of a choice    The member is left out of that packet's live mask
Member enters DRAINING between choice and launch   The packet keeps its mask, is launched in its slot
                                                   and sunk by that member's NI
Fence of the last live member with a group packet  The packet is sent whole, the job ends when the
chosen and not yet launched                        member is FENCED, then Holding
Fence cause of a member in the cycle of admission  Live at admission, leaves the mask from the next
                                                   choice, its cost released when FENCED
``POWER_BUDGET`` write in the cycle of a group     The admission uses the old budget and stands. A
admission                                          lower budget never ends an admitted group
``POWER_BUDGET`` write while the group is ready    The group ends ERROR OVER_BUDGET in the next cycle
                                                   if its cost is above the new value
Member fenced while the group is ready             Its cost leaves the group's cost from the next
                                                   cycle
Member released while the group gathers or is      It stays held and is ACTIVE from the next cycle.
ready                                              Its cost joins the group's cost, and a ready group
                                                   whose cost is then above ``POWER_BUDGET`` ends
                                                   ERROR OVER_BUDGET in the cycle after
Group and a cluster job ready in one cycle         The cluster job counts as older
Release due in the cycle of admission              Takes effect after the DMA has taken the member
                                                   fenced event queued at admission. The member
                                                   then leaves the hold and returns to its own ring
Release of a fenced member while the group runs    Takes effect once the DMA has taken the member's
                                                   fenced event. The member is then ACTIVE, leaves
                                                   the hold and returns to its own ring. It never
                                                   rejoins the group
Release written in the cycle a member's fence      Fence first, the release is refused
starts
Release of the last held member in Holding         Holding ends in that cycle, the group ring may
                                                   fetch from the next
Group end and a member fenced event in one cycle   The member event is queued first
Host SCAN packet pending for a held member         Not chosen until the member leaves the hold. It
                                                   does not delay readiness
Host SCAN packet chosen in the cycle in which its  It is sent, and readiness waits for its credit
cluster becomes held
Two branches grant one flit in one cycle           Both take it, and the flit leaves the buffer
One branch granted, another without a credit       The flit stays, its bit clear for the granted
                                                   branch, and the waiting branch requests again
Older unicast head and a younger multicast head    The unicast head wins ``o`` first, the multicast
at one input, both bound for output ``o``          head's other branches may go
``GROUP_WEIGHT`` written while the group runs      Takes effect at the next quantum or idle run
``GROUP_BASE`` or ``GROUP_SIZE`` write while a     Refused with error, nothing changes
group job is in progress
``GROUP_TAIL`` or ``GROUP_CTRL`` write while a     As in section 7.1. A disable stops further fetches
group job is in progress                           and the job runs to its end, through Holding
=================================================  ===================================================

11. Reset and corner cases
==========================

11.1 Fabric reset in mid-broadcast
----------------------------------

``rst_ni`` resets the broadcast with the rest of the fabric. The group ring
is disabled with base 0, size 2, head and tail 0, the group job and its hold
are cleared, ``grp_flush_o`` is low, ``GROUP_WEIGHT`` is 1, ``GROUP_SLOTS``
is 0, and every router's branch masks, per-branch VCs and granted-branch
flags are cleared. Group packets in the mesh and the NIs are lost, and held
credits in the NIs are cleared with the credit counters. The DMA never
writes the status of the group job that was running, so words 4, 5 and 7 of
its descriptor keep what software wrote there, and software must treat the
job as not run. The members' LRCs reload their repair chains as after any
reset.

A register access in the first cycle after reset ends reads the reset values
above, and a write of ``GROUP_BASE``, ``GROUP_SIZE``, ``GROUP_TAIL``,
``GROUP_CTRL`` or ``GROUP_WEIGHT`` by the lock owner in that cycle is
accepted. A multicast lookahead may arrive at a router in the first cycle
after reset ends, as any lookahead may. The TAP reset (``trst_ni``) does not
touch the broadcast.

11.2 Member powered off with group flits holding its branch VC
--------------------------------------------------------------

When a member's power falls while body flits of a group packet hold the VC of
its branch into its NI, the NI sinks or delivers the packet to its tail
(Network Interface document, section 9.2), and the aborted scan host takes
the rest of a delivered packet. The NI keeps draining its VC buffers, so the
branch keeps its credits coming back, the fork at the member's router is
never held by that branch, and the other members receive the packet at their
own pace. The scheduler fences the member with cause power, it leaves the
live mask from the next choice, and the branch set of later packets no
longer names it. Its held credits are due at once under the fence, so it
reaches FENCED when its last packet has drained.

11.3 A group of one member
--------------------------

A group of one member runs as a cluster job would, but through the group
class with ``GROUP_WEIGHT``, with a multicast head whose live mask has one bit
and whose branch set at every router is a single XY route. Its credits come
back in pairs. When its member is fenced, that is the last live member, so
the job ends FENCED and the group holds its weight as idle slots until the
member is released. The round keeps its length, and the member's own class
places no idle run while it is held.

11.4 Worked cases
-----------------

*Three members, one stopping.* Members A (cluster 5 at (1,1)), B (cluster 10
at (2,2)) and C (cluster 15 at (3,3)) give the live mask 0x8420. The branch
sets are {EAST} at (0,0), {EAST, NORTH} at (1,0) and (2,0), {NORTH} at
(3,0), (2,1), (3,1) and (3,2), and {LOCAL} at (1,1), (2,2) and (3,3). B's
scan host stops taking data after packet 1. The credits of packets 0 and 1
come back from all three. Packets 2 to 5 are launched, B's NI queues them,
and A and C return their pairs. B then has no credit, and the group keeps
its turns and fills them with held slots (section 4.2). A and C have all
their credits home, so their timers do not count. B's timer counts from its
last credit and expires, B drains, its NI sinks or delivers packets 2 to 5
under the fence and returns their credits, and B is FENCED. Its member
fenced event is queued, its cost is released, and the next choice has the
live mask 0x8020, with the branch set {EAST} at (2,0) and no branch to
(2,1). The job ends with A and C in the passed or failed mask and B in the
fenced mask, and B takes no idle run of its own until the job ends.

*Sixteen members at* ``L = 8``. ``B`` is 1, so 16 times 1 is 16 and the
descriptor is well formed. The ``SCAN_SETUP`` reserves 16 answer entries,
the first data packet none (it holds window 0) and each later data packet 16
(one result per member). At most two packets with answers are therefore
uncredited, and the launch rate is set by the answer room and the inbound
link (sections 9.2 and 9.3). At ``L = 7``, ``B`` is 2 and the
descriptor is malformed.

*One member.* See section 11.3. With cluster 0 as the member, the branch set
at (0,0) is {LOCAL} and the packet never leaves the hub's router.
