=============================================
Weighted Sharing and Fencing Test Plan
=============================================

1. Testbench
============

The ``share`` group of the top-level testbench ``tb_top`` (Host Access Path
Top-Level Tests, section 1) runs hw_top in the large build (4 x 4 mesh, 16
clusters of 64 SRAMs, 128 fuse records), and its refill and answer room tests
also in the small build (2 x 2 mesh, 4 clusters), with test jobs taken from the
pattern DMA's descriptor rings. It measures the requirement's fairness and
isolation targets on the injection link and drives the fence, drain and
timeout cases of the scheduler (Interface Specification, sections 10.4 and
10.5) from the hosts and the cluster pins. Expected values come from the
Interface Specification and from the reference model (scan scoreboard, March
engine, hub register model). The RTL bodies are not read.

The top-level harness (Host Access Path Top-Level Tests, section 1.1)
contains the following parts:

* hw_top, with the APB host, which makes every access, and the JTAG host,
  which takes the TAP through its reset at power-up and makes the JTAG
  accesses of ``pace_slot_regs``.
* The AXI memory model on ``axi_req_o`` and ``axi_rsp_i``, reset with the
  fabric, with a read latency of 100 cycles.
* A blank fuse macro model, so the allocator boots every cache empty.
* For every cluster a power switch and a cluster model with the 16 scan
  chains, a cell model on each of its 64 SRAMs and the whole repair chain.
  The chains can hold ``ready`` low, at random in a share of the cycles or
  in a fixed pattern of cycles.

A link monitor on the controller's link into router (0,0), described in
section 2.1, and the pin monitors are part of the group. They check only
while a test of the group runs. The monitors
take the mesh and hub links from the harness, whose probes are bound to the
routers' flit and credit ports, so no monitor names a net inside hw_top. One
more probe, bound to the ports of hw_sched, shows the monitor the SCAN
stream that the scheduler hands to the controller NI, its reset and its
takes of DMA packets (Scheduler, section 2).

The files of the group are listed below.

============================  =====================================================
File                          Contents
============================  =====================================================
``tb_top.sv``                 Block ``g_share``: pin monitors and test selection.
                              The link monitor's instance and the idle checker
                              sit outside the block, and the link monitor
                              counts only during a ``share`` test.
``tb_share_monitor.sv``       Injection link monitor
``tb_share_jobs.svh``         Pattern block, rings, descriptors, job ends, scheduler
                              register helpers and the job step process
``tb_share_tests.svh``        Sharing and isolation measurements
``tb_share_fence.svh``        Directed fencing cases
``tb_share_review.svh``       Deficit cap and chain loads behind LRC commands
                              (design review, R5 and R12)
``tb_share_pace.svh``         Slot grid, open SCAN packets and slot registers
``tb_share_slots.svh``        Slot sequence against the reference model, ready
                              phases of a lone cluster
``tb_share_slow.svh``         Credit-bound cluster among backlogged clusters, its
                              held slots and its fence
``tb_share_refill.svh``       Shares behind a 100-cycle memory and with chains of
                              1 or 2 cells, in both builds, and a fence or a
                              slowed cluster while the answer room binds
``tb_share_allowance.svh``    Packets and held slots of a window against the
                              answer allowance
``tb_share_exact.svh``        Slot by slot comparison with the exact allowance,
                              take log and slot length history
``tb_share_corner.svh``       Allowance corners: slot length rewritten, mixed
                              chains, a credit wait and a new job
``hw_sched_probe.sv``         Scheduler's SCAN stream, reset and takes of DMA
                              packets, bound to hw_sched
============================  =====================================================

The host access, injection and completion-queue steps are those of the
``path`` group (Host-to-Cluster Path Test Plan), which the two groups share. The path
model's status sweeps are turned off, because they assume host packets alone.
The job steps that the tests call most run in a process of their own, as the
host accesses do, which keeps every function of the Verilator build under
6,000 lines of C++ (Verification Plan, section 2.1).

1.1 Jobs
--------

Every job is one descriptor in its cluster's ring, with a chain length of
2,048 cells and a cost of 100. All jobs read a prefix of one pattern block of
19 patterns (40,960 slices), built by the scan scoreboard with random
stimulus and 85 percent of the bits compared. A job of ``N`` patterns reads
the first ``(N+1) * 2048`` slices. Its last window shifts the stimulus of
pattern ``N``, which is never captured, and compares pattern ``N-1``, so the
prefix is a run of its own. In the sharing tests the chains of cluster 5 flip
one captured bit of pattern 2, and the bit is a compared bit in the shared
data. That job must end FAIL with one failing pattern and one log record,
every other job OK with ``N`` results. Descriptor words 6 and 7 hold a marker
that must come back unchanged.

A job's end is read from its descriptor in the memory model, which costs no
bus cycle. A job that ends OK or FAIL must show ``done``, cause NONE, ``N``
results and the scoreboard's failing count. A job that ends FENCED must show
cause NONE, fewer than ``N`` results and no failing pattern.

The refill and answer room tests (``share_refill`` and ``share_room`` with
their variants) run in both builds and measure clusters 0 to 3 of the small
build or 0 to 7 of the large one, at weights 1, 2, 3, 4, 1, 2, 3, 4. Each
cluster has one job of ``N = n * w`` patterns, where ``w`` is its weight,
read from a pattern block of the job's own chain length. The costs are 1,
34, 67 and 100 for weights 1 to 4, and ``POWER_BUDGET`` keeps its reset
value. The memory answers every read 100 cycles after its address with every
ready high, and the chains are always ready. No chain flips a bit, so every
job that ends OK has ``N`` results and no failing pattern. These jobs last
far longer than the measurement. When it is over the host fences every
cluster that is still active, and each job must end FENCED, or OK with ``N``
results where it ended earlier. The fence tests of the answer room
(``share_room_fence`` and its variants) use the same jobs with ``n`` of 3,000
in the small build and 960 in the large one.

2. Measurements
===============

2.1 Link monitor
----------------

The monitor watches the link from the controller's network interface into
the west port of router (0,0) and the credits coming back on it. It names the
cluster of every packet by the destination of its head, and counts for each
cluster the flits, the SCAN payload flits (body and tail flits of
``SCAN_DATA``), the ``SCAN_SETUP`` and ``SCAN_DATA`` packets and the cycle of
the last head. It also checks the link itself: a flit on a VC only with a
credit (at most 4 flits without credit), no head inside an open packet, no
body flit outside one, a tail exactly at the length of the head, and every
destination a cluster of the build.

The monitor also checks the order of SCAN packets in every test. The heads
on the link must leave in the order in which the scheduler handed them to
the controller NI, with ``la_port`` left out of the comparison because the
routers rewrite it. The SCAN packets to each cluster are numbered in the
order of their heads on the link and again in the order of their heads at
the local output of the cluster's router, and each is known by its head and
its first body flit. Packet ``n`` must be the same on both sides, so a
packet that overtakes an earlier one of its cluster, or is lost or
duplicated, is a link error. At the end of every test each SCAN packet sent
must have arrived, within 5,000 cycles.

The launches of the slot grid are the SCAN heads that the scheduler hands
over. Two launches must be at least ``S`` cycles apart, and a launch whose
distance from the one before is not a whole number of slots is counted as
off the grid. A launch off the grid has slipped, so ``SLOT_STATUS`` must
count at least as many slips. The monitor's count is taken before the read
of ``SLOT_STATUS`` starts, because a launch that slips while the read is under
way can be missing from the value read. After a write of ``SLOT_CTRL`` the distance to
the next launch may hold slots of the old and the new length.

The grid starts in the first cycle in which the scheduler's reset is
released (Scheduler, section 6.3). While a test asks for it, the monitor
logs every launch with its cycle, cluster, length and type, and with the
SCAN payload that the link had carried at that cycle. It also counts the
takes of DMA packets (``take_valid_o`` with ``take_cluster_o``), dates each
at its choice in the cycle before, and can record the phase of each choice
and each launch on the grid from reset. A take finds the lane idle when
every packet taken before it has been handed over whole. Such a packet must
be launched no later than the first slot that starts 4 or more cycles after
its choice (Scheduler, section 7.2).

A SCAN VC of the link is held by a packet from its head until its tail has
been sent and all its credits are home. The monitor counts the heads sent
while the other SCAN VC was held, by the same cluster or by another one.

For the analysis of a missed figure the monitor also counts the idle link
cycles, those of them in which an open packet's VC had no credit, the idle
cycles between a tail and the next head and between the head and the tail of
each packet. While a test asks for it, the monitor also keeps the cluster
and cycle of every ``SCAN_DATA`` head in link order.

2.2 Figures
-----------

The figures are computed as listed below.

=====================  ==============================================================
Figure                 Definition
=====================  ==============================================================
Share of a cluster     SCAN flits to the cluster over the SCAN flits to all measured
                       clusters, in the window. Its error is the difference from
                       weight / sum of weights, relative to that target.
Link utilisation       Link cycles with a flit over the window's cycles
SCAN payload rate      SCAN payload flits over the window's cycles. With every class
                       backlogged with ``SCAN_DATA`` packets each slot carries 8
                       payload flits, so the target is 8 flits every ``S`` cycles
                       (Scheduler, section 6.6). The tolerance is one packet of
                       each measured cluster at each end of the window (128
                       flits).
Slips                  ``SLOT_STATUS[15:0]`` at the end of the measurement, beside
                       the monitor's launches off the grid before the read and
                       after it
Held slots             ``SLOT_IDLE[15:0]`` at the end of the measurement, the idle
                       slots placed for classes short of a SCAN credit or answer
                       room (Scheduler, section 6.4). It is printed, not judged.
                       The answer room tests judge it over the window (section 2.4).
Rate of a cluster      SCAN flits to the cluster over the window's cycles
Scan rate              Slices shifted by the cluster's chains over the window's
                       cycles
Launch rate            Payload flits of a cluster's ``SCAN_DATA`` packets over the
                       cycles from its first to its last turn start in a span, the
                       packets of its last turn left out. A turn start is a launch
                       of the cluster that follows a launch of another cluster.
Fence time             Cycles from the stop (the first cycle of the chains' hold,
                       the power switch turned off, or the first ``SCAN_DATA`` of a
                       job whose chains are never ready) to the rise of ``irq_o``
                       with only interrupt bit 1 enabled, the cycle in which the
                       cluster became FENCED. The rise of ``fence_o`` (the start of
                       DRAINING) is printed beside it.
=====================  ==============================================================

The sharing tests wait until every measured cluster has had 16
``SCAN_DATA`` packets and then 2,000 more cycles before the first window
opens. Every job is sized to outlast its windows at full link rate, and the
tests check that no ``SCAN_SETUP`` was sent and no measured job ended inside
a window, so every cluster stays backlogged. The DMA keeps its own packets
ready, which is the design review's finding on the staging buffer (Design
Review Findings, row 7). A window that a cluster could not fill would show as
a missed share.

The refill and answer room tests measure over a whole number of rounds, the
first at or above the figure that the test names. A round is the sum of the
weights times ``S`` cycles, so a steady slot sequence gives every cluster the
same count at any phase of the window. They also print each cluster's SCAN
payload rate and ``SCAN_DATA`` packets in the window beside its share.

Each figure is printed on a ``MEASURE`` line beside its target, and a missed
target is a failed check. The sharing tests read ``SLOT_CTRL`` after reset
and take its value as ``S``. With ``+SLOT=<cycles>`` a test writes that
length before the jobs start and only measures the payload rate, the rate
change after the fence and the slips, because the specification states
them for the reset value alone (Scheduler, section 11.4). Its other checks
stand.

2.3 Slot sequence
-----------------

The slot sequence is checked against the slot grid model of the reference
model (``hw_ref_slot``), which follows Scheduler, sections 6.2 to 6.6. The
model runs the deficit round robin one decision at a time over the clusters
and the host class, with quanta of 9 flits a unit of weight, at most 8
flits carried into a new quantum, a run of ``w`` idle slots placed at each
arrival at a cluster that is not ACTIVE, and a class that becomes idle at
the position left by a move. Its inputs are the weights, the packets of
each class with their flit counts, and the fence, release, weight and stop
events, each placed after a number of choices. Its output is the class of
every slot, idle slots marked, and the payload of every slot, which is 8
flits for a 9-flit ``SCAN_DATA`` packet. The model takes every backlogged
class to be eligible at each visit and the SCAN queue never to run dry, so
it has no empty slot. Host CTRL packets take no slot and are left out.

The slots seen are rebuilt from the launch log. Each launch is a slot of
its cluster, and a gap of ``m`` slots between two launches holds ``m - 1``
slots without a launch, which must be the model's idle slots. The
comparison starts at the first turn of cluster 0 in the window, where the
model starts with cluster 0 at the position and its quantum added, and runs
to the last launch of the window. Every slot must hold the cluster and the
payload of the model's. The payload that the link carried between the first
and the last launch compared must lie within 18 flits of the model's: the
16 payload flits that the controller NI's two SCAN packet buffers hold, and
one flit at each end for the edge on which the link count is sampled. The
shortest and longest turn of each measured cluster are printed.

The sharing tests measure every class backlogged with 9-flit ``SCAN_DATA``
packets. The turn that holds a job's ``SCAN_SETUP`` is not compared,
because the job's first data packets are read from memory after it and are
not ready within that turn.

A class can be marked bound in the model. It is then taken to be eligible
or held at every slot of its turn (Scheduler, section 6.2), and each of its
slots is open: the slot seen may carry the class's packet with the model's
payload or be a held slot without a launch. Both cost the class 9 flits, so
its turn of weight ``w`` takes ``w`` slots either way. The comparison
charges every launch to its cluster and every slot without a launch to the
class that the model gives it, where the model allows a slot without a
launch. The slots of each class, its slots without a launch and, of these,
its held slots (the open slots of the model) are counted.

2.4 Answer allowance
--------------------

The answer room tests hold the ``SCAN_DATA`` packets of every measured
cluster against its answer allowance (Interface Specification, section
10.3). With chains of ``L`` cells, ``L`` below 8, every packet of a job
reserves ``k = 1 + floor(7 / L)`` answer entries. Each slot placed for a
cluster adds ``S`` quarter entries to its allowance and each packet takes
``4k``, so over a window of whole rounds a backlogged cluster of weight
``w`` sends ``rounds * w * S / 4k`` packets, or one a slot where ``4k`` is
at most ``S``. The allowance lies between 0 and 128 quarter entries at
either end of the window, which bounds the difference from that count by
``128 / 4k`` packets. One more packet is allowed because a packet can be
taken on one side of an edge and reach the link on the other, and one more
for each launch off the grid in the window, because a slip can take a slot
out of it. A cluster whose own answer room can run short (section 2.5)
may send fewer packets, because a packet short of room is held (Interface
Specification, section 10.3), so for it the count is only a ceiling.

The figures of the two chain lengths at ``S = 13`` are listed below.

=======  ===  ================  =====================
Chain    k    Packets per slot  Tolerance per cluster
=======  ===  ================  =====================
1 cell   8    13/32             5 packets
2 cells  4    13/16             9 packets
=======  ===  ================  =====================

``SLOT_IDLE`` is read just before the window opens and just after it
closes. The difference of the two reads is held against the slots of the
window less the clusters' expected packets, within the sum of their
tolerances. It is also held against the slots less the ``SCAN_DATA``
packets seen on the link, within the 2 packets that the controller NI can
hold, one slot for each launch off the grid and the slots that start during
the two reads, rounded up, plus one. Where a cluster's own answer room can
run short, the first comparison gives only a floor on the held slots. The
slots of the window are the sum of the weights times its rounds. Each cluster's count and the held slots are
printed on ``MEASURE`` lines.

With more than 8 admitted clusters the staging slots limit the clusters
before the allowance does (Interface Specification, section 10.4), so the
rule gives no figure. ``share_room_sixteen`` and
``share_room_sixteen_staged`` print the allowance's count as a bound beside
the packets seen, and the held slots, and judge neither.

2.5 Exact allowance
-------------------

The answer room rows and the allowance tests also judge every slot of each
measured cluster against the answer allowance of the Interface
Specification, section 10.3. The model (``hw_ref_allowance`` in the
reference model) holds a cluster's allowance in quarter entries. A slot
placed for the cluster carries its next packet of count ``k`` when the
allowance plus the slot's ``S`` is at least ``4k``, and then leaves the
lesser of 128 and the allowance plus ``S`` less ``4k``. Otherwise it is a
held slot and leaves the allowance plus ``S``. A packet of count 0 always
goes. A ``SCAN_SETUP`` counts 1, and a ``SCAN_DATA`` packet the count of
section 14.3, which is the bound ``1 + floor(7 / L)`` for chains below 8
cells. From 8 cells on, packet
``p`` of a job of ``N`` patterns counts 1 when ``j = floor(8p / L)`` lies
between 1 and ``N`` and window ``j`` ends within the packet's slices, and 0
otherwise. Where the packet's number is not known, both counts are
followed.

The owner of each slot comes from the slot model of section 2.3, with
every measured cluster backlogged and bound, so each fills ``w`` slots of
a round with packets or held slots. A slot without a launch is its owner's
held slot. A launch in another cluster's slot, or in an idle slot of a
fenced cluster, is a difference.

The model keeps the allowance as the set of values that the slots seen so
far allow. A comparison that starts in mid-job, as in the answer room
rows, gives every cluster all 129 values, and each slot removes the values
that would have given the other outcome. The model is pinned down once one
value is left. A slot on whose outcome all values left agree is judged
exactly, and a slot that no value left explains is a difference, after
which the model starts again from every value. Where ``S`` and ``4k`` have
a common factor, as 12 and 32 have, values that differ by less than the
factor give the same slots, so the set keeps that size and every slot is
still judged exactly. Note that in steady state the slots fix the
allowance only up to an offset. A design that tests the allowance before
it adds the slot's ``S`` therefore gives the same steady slots, one slot
later, and differs only at a job's start and at a change of ``S``, which
the allowance tests reach.

The ``S`` that a slot adds is the slot length in the cycle of its
placement. A packet is placed at its choice, one cycle before the take
that the scheduler probe shows, and a held slot within the 5 cycles before
its slot starts. A ``SLOT_CTRL`` write is dated by the cycle of its APB
access phase, and the new length holds from the next cycle. Where a
placement window holds the write, both lengths are followed. A slot's own
length is that of its first cycle, and the slots without a launch between
two launches are rebuilt from those lengths. Within a window that a test
sets, a slot whose packet is within the allowance may also be held, for
want of a credit or answer room, and it leaves the allowance as it was.
The model then follows the allowance exactly through the window, and only
whether such a slot may be held is not judged.

A cluster whose own answer room can run short is treated so in every slot,
because its held slots for room depend on the time to its credits and
answers, which is not specified. A cluster's 16 answer entries hold
``n = floor(16 / k)`` packets of count ``k``. The allowance leaves at most
``S - 1`` quarter entries after a packet, so consecutive packets of the
cluster lie at least ``m`` of its slots apart, ``m`` being ``floor(4k /
S)`` or 1. Where ``n * m`` is at least the cluster's weight, the packet
``n`` places before any packet lies a whole round or more back, and the
tests take that round as time enough for that packet's credit and the
DMA's take of its answers. Such a cluster, and every cluster on chains of
8 cells or more, is judged exactly. The chains of the tests are listed
below. ``n * m`` is at least 4 on each, so every measured cluster, at
weights 1 to 4, is judged exactly.

=======  ===  ==============  ===  ===  ========
Chain    k    ``S``           n    m    ``n * m``
=======  ===  ==============  ===  ===  ========
1 cell   8    12, 13 or 15    2    2    4
2 cells  4    12 or 13        4    1    4
3 cells  3    12              5    1    5
=======  ===  ==============  ===  ===  ========

For every cluster the comparison prints its slots, its held slots, the
slots judged exactly and the slot at which its model was pinned down. The
first 12 differences are printed with the slot's index, cycle and cluster,
the outcome expected with the allowance and ``S`` behind it, and the slot
seen. Any difference fails the test.

``share_allow_new_job`` follows one cluster from admission instead. Its job's
first data packets are read after admission and its turns can then be
passed, which the slot model does not follow. The other clusters run chains
of 16 cells, which the allowance never holds, and neither their credits nor
their own answer room bind, so every slot without a launch is the tested
cluster's held slot and no slot model is needed. At each ``SCAN_SETUP`` the
model starts from 0 with the ``SCAN_SETUP`` next, so the job's first slot
must carry it. After the job's last data packet the cluster has no slot
until the next ``SCAN_SETUP``, and a slot without a launch there is a
difference.

3. Tests
========

A test is chosen by ``+TEST=<name>``. ``+LINK_TRACE=<cycles>`` prints the
monitor's counts at that period, ``+WINDOW=<cycles>`` sets the window of
``share_isolation`` and the first window of ``share_slow_fence``, and
``+SLOT=<cycles>`` the slot length (section 2.2).
With ``+MID_TURN=<packets>`` ``share_isolation`` fences cluster 15 from the
host right after that many packets of one of its turns are taken, in place
of the chains' hold.
``share_room_fence`` takes the chain length from ``+CHAIN=<cells>``, the
stopped cluster from ``+STOP_CLUSTER=<index>`` (the last measured one by
default), the stop from ``+STOP_AT=<cycles>`` after the jobs are posted
(24,000 by default) and the number of measured clusters from
``+CLUSTERS=<count>``, at most 8.
``share_room_slow`` takes ``+CHAIN`` in the same way, the slowed cluster from
``+SLOW_CLUSTER=<index>`` (the last measured one by default) and the share
of cycles in which its chains are ready from ``+SLOW_PERCENT=<percent>``
(2 by default).
With ``+POLL=<cycles>`` ``share_isolation`` also reads ``NI_ID`` of cluster 0
from the APB host at that period through the completion queue, from the
warm-up to the end of the measurement, so CTRL packets share the link with
the SCAN stream. Each read carries its own tag (64 tags from ``0xC0``), and
each completion entry must match one outstanding read by its tag and be
``RD_DATA`` with the register's value. An entry that matches no outstanding
read fails, and so does a second answer to a read, because the scheduler
reserves an answer entry for every read that it accepts and charges the
``RD_DATA`` to it (Scheduler, sections 4.3 and 8.2). When the measurement
ends, polling stops and the reads still in flight are waited for. A read
without an answer within the answer bound of that stop fails, and an
answer seen during the measurement may come at most the bound plus one
polling period after its commit, because the queue is read once a period.

The scheduler's specification gives no bound from a commit to its answer, so
the answer bound is derived from its rules. A read that has been chosen is
answered within ``PROGRESS_TIMEOUT`` or its cluster becomes DRAINING
(section 9.2). A read committed behind it waits for that answer (section
4.4) and then for the host class's turn, at most a round of slots. The bound
is therefore twice ``PROGRESS_TIMEOUT`` plus the sum of the weights and the
host weight times the longest slot of 15 cycles, which is 2,363 cycles at
the reset values.

The tests are listed below.

==============================  ======================================================
Test                            Stimulus and checks
==============================  ======================================================
``share_fair``                  Eight clusters (0, 5, 10, 15, 3, 6, 9, 12) with
                                weights 1, 2, 3, 4, 1, 2, 3, 4 run jobs of 4, 9, 14
                                and 19 patterns, so all of them end together. After
                                the warm-up ``JOB_STATUS`` must show 8 jobs admitted
                                at a cost of 800. Over 200,000 cycles each share must
                                be within 3 percent of its target, and the SCAN
                                payload must be 8 flits every ``S`` cycles. The slot
                                sequence of the window must match the reference
                                model (section 2.3). No launch
                                may slip. The memory model and ``PDMA_STATUS`` must
                                show 16 reads in flight. Every job must end with its
                                expected status and the log must hold the one failing
                                result. No cluster may be fenced.
``share_isolation``             The same clusters and weights. After a window of
                                100,000 cycles (shares checked) cluster 15 (weight 4)
                                holds its chains not ready. It must be FENCED within
                                2,048 cycles of the stop by its scan progress timer
                                (``CL_CTRL`` causes and unit bits, ``FENCE_STATUS``,
                                every credit home in ``CL_STATUS``). The rate of every
                                other cluster over 100,000 cycles from the fence must
                                differ from its rate before the stop by less than 2
                                percent, and no flit may go to cluster 15. The slot
                                sequences of the window before the stop and of the
                                window after the fence must match the reference
                                model, the second with an idle run of 4 slots in
                                place of each turn of cluster 15. No launch
                                may slip. Its job ends FENCED and the others OK or
                                FAIL.
``share_isolation_held``        ``share_isolation`` with the chains of cluster 15
                                ready in 5% of the cycles at random from the start
                                (``+SLOW=5``), so its credits cover only part of
                                each turn of weight 4 and it fills the rest with
                                held slots. Its share before the stop is printed
                                and not judged, and the window before the stop is
                                compared with the model in which cluster 15 is
                                bound (section 2.3). The other clusters' rates must
                                move by less than 2% after its fence, and the held
                                slots of ``SLOT_IDLE`` are printed.
``share_isolation_mid_turn``    ``share_isolation`` with windows of 50,000 cycles,
                                in which the host fences cluster 15 by ``CL_CTRL``
                                right after the second packet of one of its turns
                                is taken (``+MID_TURN=2``). The write takes less
                                than a slot, so the fence must rise after 1 to 3 of
                                the 4 packets of that turn. Its chains stay ready. The
                                slot sequence from the first window to the end of
                                the second is compared with the model, in which the
                                cluster becomes idle after its last packet launched.
                                Its next turn must then be an idle run of 4 slots at
                                its next arrival, and no run may come earlier. The
                                cluster's last take must come before its fence rise
                                at the tile. The fence must show the host cause
                                alone. When the fence rises at the tile, at least
                                one SCAN packet of cluster 15 must be open: handed
                                to the controller NI and not yet on the link, on
                                the link or in the mesh with its head not yet at
                                the cluster's port, or with its head at the port
                                and its tail not yet there.
``share_weights``               The same clusters with weights 1, 2, 3, 4, 1, 2, 3, 4
                                for 50,000 cycles (shares checked), then 4, 3, 2, 1,
                                4, 3, 2, 1 written while the jobs run. After 2,000
                                cycles the shares over 100,000 cycles must follow the
                                new weights within 3 percent. No launch may slip.
``share_slow``                  The clusters and weights of ``share_fair``, with the
                                chains of cluster 15 (weight 4) ready in the first
                                cycle of every 16, and its job sized to outlast the
                                window at that rate. Over 200,000 cycles in whole
                                rounds, from the first launch of a turn of cluster 0
                                to that of a later turn, the slot sequence must
                                match the model with cluster 15 bound. Cluster 15
                                must have exactly the model's slots, filled or held,
                                and every cluster's slots must be within 3 percent
                                of its weight share. ``SLOT_IDLE``, read at every
                                turn start of cluster 0, must rise in each round by
                                the held slots of that round in the sequence, and at
                                least one slot must be held. The flit rate of
                                every cluster is printed. No launch may slip, no job
                                may send a ``SCAN_SETUP`` or end in the window, and
                                every job must end with its expected status. Then
                                ``SLOT_CTRL`` is written with its own value at a
                                turn start of cluster 0. ``SLOT_IDLE`` must read 0
                                after it and count the held slots of the sequence
                                again, round by round, over the next 10,000 cycles.
``share_slow_fence``            ``share_slow`` with a window of 100,000 cycles, then
                                the chains of cluster 15 held not ready. It must be
                                FENCED within 2,048 cycles of the stop by its scan
                                progress timer, with every credit home. Over
                                200,000 cycles from the first turn of cluster 0
                                after the fence, the rate of every other cluster
                                must differ from its rate before the stop by less
                                than 2 percent, no flit may go to cluster 15, and
                                the slot sequence must match the model with an idle
                                run of 4 slots for each turn of cluster 15.
                                ``SLOT_IDLE`` must not change over that window,
                                because the runs of a fenced cluster are not
                                counted. No launch may slip, and no other job may end
                                in either window. The job of cluster 15 ends FENCED
                                and the others OK or FAIL.
``fence_power_vc``              Jobs on clusters 15, 0, 5 and 10. In the cycle after a
                                ``SCAN_DATA`` head to cluster 15 leaves the
                                controller, the power switch of cluster 15 is turned
                                off, so the packet's body flits are in the mesh. The
                                cluster must be FENCED within 2,048 cycles with cause
                                power and every credit home. No head may go to it
                                after it is FENCED. The other clusters must receive
                                flits in the 5,000 cycles after the fence and their
                                jobs must end OK. After power returns and a release,
                                a new job on cluster 15 must end OK.
``fence_hung_polled``           A job on cluster 9. ``REG_RD`` packets of ``NI_ID`` are
                                injected every 500 cycles, and the chains hold ready
                                low just after one of them. The cluster must be
                                FENCED within 2,048 cycles of the stall by its scan
                                timer alone. At least two reads committed during the
                                stall must be answered with data, at least two later
                                ones with ``COMPL`` FENCED from REGS, and no read
                                after a FENCED answer with data. The job ends FENCED.
``fence_slow_axi``              ``PROGRESS_TIMEOUT`` at its minimum of 1,024 and a
                                memory read latency of 1,536 cycles. A job of 2
                                patterns on cluster 2 must end OK with the cluster
                                never fenced, while the longest wait between two of
                                its ``SCAN_DATA`` packets exceeds the timeout.
``fence_slow_axi_1100``         The same at a read latency of 1,100 cycles, where
                                the wait from the job's ``SCAN_SETUP`` to its first
                                ``SCAN_DATA`` must exceed the timeout.
``fence_mbist_long``            ``PROGRESS_TIMEOUT`` at 1,024. March C- over 1,024 rows
                                of 8 words on cluster 1 (81,920 operations) with a
                                checkerboard run queued behind it. Meanwhile a job
                                on cluster 4 whose chains are never ready must be
                                FENCED within 2,048 cycles of its first
                                ``SCAN_DATA`` by the scan timer. Both MBIST runs must
                                be answered as the March model predicts, the second
                                after the first left the bus, and cluster 1 never
                                fenced.
``fence_release``               A job on cluster 7. A release of the ACTIVE cluster
                                and a write of both bits must be refused. Its power
                                falls, it must be FENCED with cause power and its job
                                end FENCED. A fence bit then changes nothing. A
                                release while the power is off must be held pending
                                with the cluster FENCED. When the power returns the
                                cluster must turn ACTIVE only after its repair chain
                                is loaded (at least 2,560 shifts), with no cause
                                left. A host fence and release follow, then a job
                                that must end OK.
``fence_lrc``                   After the allocator's boot and a quota of 4 for every
                                cluster, three failing bits in one word of SRAM 1 of
                                cluster 15 make its cache request spare row 0. The
                                host fences the cluster when the request leaves the
                                tile. The fence must rise before the grant can reach
                                the cluster, that is before the grant's head leaves
                                the allocator plus 2 cycles for each of the 7 routers
                                on its way. While FENCED the
                                wrapper of SRAM 1 must receive the spare row through
                                the repair chain. After the release ``LRC_STATUS``
                                must show one entry and nothing outstanding,
                                ``LRC_ENTRY[0]`` the soft row, ``LRC_ENTRY[1]``
                                nothing, and ``ALLOC_ACTIVE`` one record owned. March
                                C- must then pass on the repaired SRAM.
``fence_lrc_load``              ``PROGRESS_TIMEOUT`` at 1,024. Two ``LRC_CMD`` RELOAD
                                to cluster 11 back to back, each answered after a
                                whole load of the 2,560-bit chain. Both must be
                                answered OK more than two loads after the first
                                commit, with the cluster never fenced. Then a
                                RELOAD is outstanding when the host fences the
                                cluster: it must be FENCED (cause host, every
                                credit home) before the RELOAD's ``COMPL`` reaches
                                the controller, and the ``COMPL`` must be OK. After
                                the release a job must end OK (design review, R5).
``share_deficit_cap``           Clusters 0, 5, 10 and 15 at weight 1 with jobs of 2
                                patterns and ``PROGRESS_TIMEOUT`` at 65,535. Once all
                                stream, the chains of cluster 0 are held for 6,000
                                cycles, so its job stays backlogged without credits.
                                In the 4,000 cycles after they run again, cluster 0
                                must never take two ``SCAN_DATA`` packets with no
                                packet to another cluster between them, because at
                                most 8 flits of its deficit are kept when a quantum
                                of 9 is added. No cluster may be fenced and every
                                job must end OK (design review, R12).
``fence_job_timer``             ``JOB_TIMEOUT`` of 20,000 and a job of 19 patterns on
                                cluster 6. DRAINING must start 20,000 cycles after
                                admission (checked against the ``SCAN_SETUP`` on the
                                link, within 32 cycles before and 8 after), the
                                cluster must be FENCED with cause job timer alone and
                                every credit home, and the job end FENCED with job
                                state none in ``CL_CTRL``. After the release a job
                                must end OK.
``share_polled``                ``share_isolation`` with a read every 200 cycles. The
                                rate change and the slips are checked as without
                                the reads, because CTRL flits take only cycles that
                                no SCAN flit can use. Every read must be answered
                                exactly once, matched by tag.
``pace_fence_open``             Clusters 15, 0, 5 and 10 at weights 2, 1, 1, 1. The
                                delay from the start of a ``CL_CTRL`` write to the
                                fence is first measured on cluster 15 while it is
                                idle. With the jobs running, the host fence of
                                cluster 15 is then timed to rise just after the head
                                that follows its last packet of a turn, so that the
                                two SCAN VCs are held by a packet of cluster 15 and
                                one of another cluster. A fence that misses this
                                case is released and a new job started, at most 6
                                times. Each fence must make the cluster FENCED
                                within 2,048 cycles with cause host and every credit
                                home, and end its job FENCED. No head may go to it
                                after it is FENCED, the others must receive flits
                                and end OK, and after a release a job must end OK.
``pace_power_open``             The same clusters. The power of cluster 15 falls
                                when its two packets hold both SCAN VCs with body
                                flits still to be sent. It must be FENCED within
                                2,048 cycles with cause power and every credit home,
                                the others must go on and end OK, and after power
                                returns and a release a job must end OK.
``pace_same_cluster``           The same clusters with jobs of 2 patterns. At least
                                one head of cluster 15 must be sent while its earlier
                                packet holds the other SCAN VC, and every job must
                                end OK. The order is checked by the monitor.
``pace_slot_rewrite``           The same clusters. ``SLOT_CTRL`` is written to 15, 9,
                                12 and back to its first value while the jobs run,
                                3,000 cycles apart. The launches must keep the grid
                                of each length with the slips counted, none may slip
                                at 15, a write must clear the count, and
                                ``SLOT_STATUS[19:16]`` must show the new length.
                                Every job must end OK with all its results, and
                                every packet arrive in order.
``pace_slot_regs``              ``SLOT_CTRL`` and ``SLOT_STATUS`` read by both hosts at
                                reset (13 and 0x000D0000), written and read back from
                                the APB host and then from the JTAG host, each while
                                it owns the lock. Lengths below 9 (8, 7, 0, and 0 in
                                bits [3:0] with the upper bits set) are refused with
                                an error and change nothing, a write from the host
                                without the lock is refused, bits [31:4] are ignored
                                and read zero, 9 and 15 are taken, and a write of
                                ``SLOT_STATUS`` changes nothing.
``pace_lone_cluster``           A job of 2 patterns on cluster 15 alone, whose
                                packets are chosen at every phase of the slot by its
                                credit loop. It must end OK and no launch may slip.
``pace_ready_phase``            A job of 2 patterns on cluster 10 alone, with its
                                chains ready in half of the cycles at random, so its
                                credits, and with them its takes, come at any phase
                                of the slot. The cluster holds its turn between its
                                credits, and ``SLOT_IDLE`` must show held slots, so
                                that the takes are judged beside them. Every phase
                                must see a take that finds the lane idle. No launch
                                may slip, every launch must
                                fall on a slot start of the grid from reset, and
                                every packet taken with the lane idle must be
                                launched no later than the first slot that starts 4
                                or more cycles after its take. The job must end OK.
``share_refill``                Small build, ``SLOT_CTRL`` written to 11, chains of
                                16 cells and ``N = 200 * w``. The jobs are posted
                                lightest first, each once the cluster before it has
                                sent its first ``SCAN_DATA`` packet, so the staging
                                buffer fills while the clusters join. From 4,000
                                cycles after the last job, over 14,080 cycles (128
                                rounds), each share must be within 3 percent of its
                                target and no set-up may fall in the window. Then
                                cluster 3 (weight 4) holds its chains not ready. It
                                must be FENCED within 2,048 cycles of the stop by its
                                scan progress timer, with every credit home. From
                                1,500 cycles after the fence, over an equal window,
                                the rate of every other cluster must differ from its
                                rate before the stop by less than 2 percent, and no
                                flit may go to cluster 3. Slips and held slots are
                                printed.
``share_refill_large``          ``share_refill`` in the large build with clusters 0
                                to 7, fencing cluster 7. A window is 64 rounds
                                (14,080 cycles).
``share_refill_large_four``     ``share_refill_large`` with clusters 0 to 3 alone
                                (``+CLUSTERS=4``), fencing cluster 3.
``share_room``                  Small build at the reset ``S`` of 13, chains of 1
                                cell and ``N = 1,600 * w``, every job posted at once.
                                The window opens 3,000 cycles after the last job and
                                lasts 12,090 cycles (93 rounds) or more, in whole
                                rounds, until every cluster has sent 50
                                ``SCAN_DATA`` packets in it, at most 200,000 cycles.
                                Each share must then be within 3 percent of its
                                target, each cluster's share of the compared slots
                                within one turn of its weight's share, and every
                                cluster must launch a ``SCAN_DATA`` packet. A
                                cluster whose own answer room can run short
                                (section 2.5) would keep its slots but not its
                                flits, so the flit shares would then be printed
                                only. No cluster of these rows can. No set-up may
                                fall in the window. The packets and
                                held slots of the window must follow the answer
                                allowance (section 2.4).
``share_room_l2``               ``share_room`` with chains of 2 cells and
                                ``N = 800 * w`` (``+CHAIN=2``).
``share_room_l2_large``         ``share_room_l2`` in the large build with clusters
                                0 to 7, over 12,220 cycles (47 rounds) or more.
``share_room_l2_large_four``    ``share_room_l2_large`` with clusters 0 to 3 alone
                                (``+CLUSTERS=4``), over 12,090 cycles (93 rounds) or
                                more.
``share_room_large``            ``share_room`` in the large build with clusters 0 to
                                7, over 12,220 cycles (47 rounds) or more.
``share_room_sixteen``          ``share_room_large`` with all 16 clusters at weight 1
                                (``+CLUSTERS=16``). No share is promised beyond 8
                                admitted clusters, so the shares are printed and
                                not judged. From 3,000 cycles after the jobs, every
                                cluster must launch a ``SCAN_DATA`` packet in each
                                of 4 spans of 3,120 cycles (15 rounds), and no job
                                may end or start a set-up. The allowance figures
                                are printed.
``share_room_sixteen_staged``   ``share_room_sixteen`` with the jobs posted one by
                                one, each once the cluster before it has sent its
                                first ``SCAN_DATA`` packet (``+STAGGER``).
``share_room_fence``            Small build at the reset ``S`` of 13, chains of 1
                                cell and ``N = 3,000 * w``, every job posted at
                                once, so the answer room limits every cluster.
                                Cluster 3 (weight 4) holds its chains not ready
                                24,000 cycles after the posts. The 3 windows of
                                6,110 cycles (47 rounds) that end at the stop are
                                measured, and 3 more from 2,500 cycles after the
                                stop. Before the stop each cluster's share of the
                                compared slots must be within one turn of its
                                weight's share. The flit shares are judged as in
                                ``share_room``, where also every cluster has sent
                                50 ``SCAN_DATA`` packets in the span, and are
                                printed otherwise. The stopped cluster must be
                                FENCED within 2,048 cycles of the stop by its scan
                                progress timer, with every credit home, and its
                                job must end FENCED. The launch rate of every other
                                cluster after the fence must differ from its rate
                                before the stop by less than 2 percent, because a
                                held turn keeps its slots and each cluster's
                                answer entries are its own (Interface
                                Specification, section 10.4). No flit may go to the
                                fenced cluster, and no set-up or other job end may
                                fall in either span. The rates and held slots of
                                each window, the slips and the fence time are
                                printed.
``share_room_fence_c2``         ``share_room_fence`` with cluster 2 (weight 3)
                                stopping (``+STOP_CLUSTER=2``).
``share_room_fence_c0``         ``share_room_fence`` with cluster 0 (weight 1)
                                stopping.
``share_room_fence_l2``         ``share_room_fence`` with chains of 2 cells
                                (``+CHAIN=2``), where four packets fit a cluster's
                                own answer room.
``share_room_fence_large``      ``share_room_fence`` in the large build with
                                clusters 0 to 7 and ``N = 960 * w``, cluster 7
                                (weight 4) stopping 24,000 cycles after the posts.
                                The windows last 8,060 cycles (31 rounds), 2 on
                                each side. A weight-1 cluster sends about 16
                                packets in the span, so the shares are printed and
                                not judged.
``share_room_fence_large_c4``   ``share_room_fence_large`` with cluster 4 (weight 1)
                                stopping 12,000 cycles after the posts, with one
                                window on each side.
``share_room_slow``             Small build at the reset ``S`` of 13, chains of 1
                                cell and ``N = 1,600 * w``, every job posted at
                                once. From 4,000 cycles after the posts the scan
                                rate of every cluster is measured over 8,320
                                cycles (2 allowance periods). The chains of
                                cluster 3 (weight 4) are then ready in 2% of the
                                cycles, drawn anew in each cycle. From 4,160
                                cycles (1 period) after the slow-down the scan
                                rate of every other cluster over an equal window
                                must differ from its rate before by less than 2
                                percent, because a cluster runs short of answer
                                room only through its own packets (Interface
                                Specification, section 10.3). The slowed cluster
                                must still shift and must not be fenced. Both
                                windows must follow the exact allowance (section
                                2.5), where the slowed cluster may hold a slot for
                                a credit or answer room from the slow-down on. No
                                set-up or job end may fall in either window. The
                                launch rates, slips and held slots are printed.
``share_room_slow_c1``          ``share_room_slow`` with cluster 1 (weight 2)
                                ready in 7% of the cycles.
``share_room_slow_c0``          ``share_room_slow`` with cluster 0 (weight 1)
                                ready in 5% of the cycles.
``share_room_slow_l2``          ``share_room_slow`` with chains of 2 cells,
                                ``N = 800 * w`` and cluster 2 (weight 3) ready in
                                2% of the cycles.
``share_room_slow_large``       ``share_room_slow`` in the large build with
                                clusters 0 to 7 and ``N = 960 * w``, cluster 3
                                (weight 4) ready in 3% of the cycles. The windows
                                last 16,640 cycles and the wait after the
                                slow-down 8,320 cycles, 2 periods and 1.
``share_room_slow_large_c7``    ``share_room_slow_large`` with cluster 7 (weight
                                4) ready in 6% of the cycles.
``share_room_slow_large_l2``    ``share_room_slow_large`` with chains of 2 cells
                                and cluster 2 (weight 3) ready in 7% of the
                                cycles.
``share_allow_slot``            Small build, clusters 0 to 3 at weights 1 to 4 on
                                chains of 1 cell with ``N = 1,600 * w``, every job
                                posted at once at ``S = 13``. From 3,000 cycles
                                after the posts the link runs 40 rounds at 13,
                                then ``SLOT_CTRL`` is written to 15 at a slot
                                start, and 40 rounds later back to 13 for 40 more.
                                Every slot must follow the exact allowance with
                                the ``S`` of its placement (section 2.5). In each
                                of the three spans every cluster must send the
                                packets that the ``S`` of its slots gives,
                                ``w * S / 32`` a round, within one packet.
``share_allow_mix``             Small build, chains of 1, 2, 3 and 16 cells on
                                clusters 0 to 3 at weights 1 to 4, with ``N`` of
                                1,600, 800, 540 and 200 times ``w``, at
                                ``S = 12``. Over 120 rounds from 3,000 cycles
                                after the posts every slot must follow the exact
                                allowance, each cluster must have its weight's
                                share of the slots within one turn, and its
                                packets within one of ``w * S / 4k`` a round, or
                                one a slot where ``4k`` is at most ``S``. Clusters
                                2 and 3 (counts 3, and 0 or 1) must hold no slot.
                                The flit shares are printed.
``share_allow_wait``            Small build, clusters 0 to 3 at weights 1 to 4,
                                cluster 0 on chains of 1 cell and the others on
                                16 cells, with ``PROGRESS_TIMEOUT`` at 16,384.
                                After 20 rounds from 3,000 cycles after the
                                posts, the chains of cluster 0 are ready one
                                cycle in 100 for 4,000 cycles and then in every
                                cycle for 40 rounds. From the cycle in which its
                                ready is lowered to its first launch after it is
                                raised again, a slot of cluster 0 whose packet is
                                within the allowance may be held, because its
                                credits and its own answer room bind. The other
                                clusters keep their own answer entries, so every
                                slot, theirs throughout, must follow the exact
                                allowance. Cluster 0 must hold slots with its
                                packet within the allowance, its allowance must
                                stay below ``4k``, and its first run of packets
                                once its chains are ready again must be the run
                                that the allowance ahead of it gives, one packet
                                at ``S = 13``. Where the slots before have not
                                pinned that allowance down, the run must lie
                                between the runs of the lowest and highest values
                                left.
``share_allow_wait_l1``         ``share_allow_wait`` with the other clusters on
                                chains of 1 cell (``+OTHER_CHAIN=1``), so each of
                                them holds up to two packets of count 8 in its own
                                answer entries too. They are judged exactly
                                throughout.
``share_allow_new_job``         Small build, clusters 0 to 2 at weights 1 to 3 on
                                chains of 16 cells, and cluster 3 at weight 2 on
                                chains of 1 cell. From 3,000 cycles after the
                                first three jobs, cluster 3 gets a job of 71
                                patterns (9 data packets) and a long one behind
                                it in its ring, so the second is admitted as soon
                                as the first has ended. The first job must end
                                OK. Cluster 3 is followed from each admission
                                (section 2.5), so each job's first slot must carry
                                its ``SCAN_SETUP`` and its allowance must start
                                from 0. The rule leaves the first job an
                                allowance of 7, and a second job that kept it
                                would differ from its fifth slot on.
==============================  ======================================================

The ``share_room`` and ``share_room_fence`` rows of up to 8 clusters also
compare each window with the exact allowance, each cluster's model pinned
down by the slots of the window (section 2.5). In ``share_room_fence`` the
stopped cluster has idle slots in the window after its fence. The rows of 16
clusters print that they are not compared, because a cluster whose packet
has not landed is passed there.

In ``share_slow`` and ``share_slow_fence`` the scan host of cluster 15 takes
8 slices in 128 cycles, where its 4 slots of a round of 20 at ``S = 13``
come every 65 cycles on average. Its credits therefore cover about 2 packets
a turn, and the other slots of the turn are held (Scheduler, section 6.6).
The pattern of ready cycles is fixed, so both simulators draw the same one.
``SLOT_IDLE`` is read at the first launch of every turn of cluster 0. The
last slot of cluster 15 has then been placed, and its next turn is 16 slots
away, so no held slot is counted during the read. The comparison of these
windows ends with the slot before the closing turn start, so the held
slots at the end of the last round are compared too. The two tests are split
because the weight-4 jobs of the pattern block last about 330,000 cycles,
which does not cover 200,000 cycles before and after the fence.

``pace_fence_open``, ``pace_power_open`` and ``pace_same_cluster`` write
``SLOT_CTRL`` to 9 before their jobs start, unless ``+SLOT`` is given. At the
reset length of 13 the mesh keeps up with the grid, so the controller NI
seldom holds two SCAN packets and the cases that these tests need do not
arise. At 9 the mesh falls behind the grid and launches slip, which these
tests allow.

The sharing tests are also listed at ``S`` = 9, 10, 11 and 12 with
``+SLOT``, as ``share_fair_s9``, ``share_isolation_s10`` and so on. These
rows measure the figures from which the reset value of ``SLOT_CTRL`` is
chosen (Scheduler, section 11.4) and belong to the full run, not to CI.
Each prints the rate change of the other clusters, the slips of
``SLOT_STATUS`` and the SCAN payload. ``share_polled_s9`` to
``share_polled_s12`` measure ``share_isolation`` with a read every 200
cycles at the same lengths, for comparison with the rows without reads.

At a read latency of 100 cycles and ``S = 11`` a round of weights 1 to 4
lasts 110 cycles, so the reads issued at one turn of a weight-4 cluster must
have landed 66 cycles after the turn ends (Interface Specification, section
14.3). The same weights twice over make a round of 220 cycles, which covers
the read, so ``share_refill_large_four`` measures four clusters in the
large build. With chains of 1 or 2 cells each ``SCAN_DATA`` packet reserves 8
or 4 of its cluster's own 16 answer entries until its credit (Interface
Specification, section 10.3), and the answer allowance binds before the
link does. In the large build a weight-1
cluster then sends about one packet in 1,000 cycles, and a window of 12,000
cycles holds so few of its packets that one packet is 8% of its share. The
window grows until the lightest cluster has sent 50 packets, so one packet
is at most 2% of its share.
With eight clusters a weight-4 cluster takes 20% of the link, against 40%
with four, so ``share_room_l2_large_four`` measures clusters 0 to 3 alone to
give the large build the load of the small one.

The fence tests of the answer room compare launch rates. A weight-1
cluster of the large build sends one packet in about 1,000 cycles, so a
window edge that cuts one of its packets would move its rate in a window by
up to 12%. A weight-3 cluster sends its packets 3 in a row, and counting from
the first packet of one turn to the last packet of another moves its rate
by about 1.4% in the large build. Turn starts come once a round, or once in
a whole number of rounds, so the launch rate of a steady slot sequence does
not depend on where the span starts.
``share_room_fence_c0`` and ``share_room_fence_l2`` pass on the current
design and must keep passing.

The slow-down rows count the slices shifted at each cluster's chains. An
allowance period is 32 rounds (4,160 cycles in the small build and 8,320 in
the large one at ``S = 13``). While the allowance alone holds every
cluster, the slot sequence and the shifts repeat every period, so a window
of whole periods gives the same count at any phase and a change of a rate
is a change of the sequence. The ready draw of the slowed cluster is random,
so its own figures can differ between the simulators.

Every test ends with the whole-run checks: no SRAM bus error in the cluster
models, no unexpected completion entry, no link rule broken, no AXI or fuse
interface protocol error, no APB time-out, every output idle in reset and
every cluster output idle three cycles after its power fell.

4. Running
==========

``make test-team ONLY='^(share|fence|pace)_'`` runs the tests in the team's
simulator and ``make test-verilator ONLY='^(share|fence|pace)_'`` in
Verilator. All but the small-build rows of the refill and answer room tests run in
the large build of ``tb_top``, which Verilator builds once for every large
top-level test. ``share_fair``, ``share_isolation``,
``share_weights``, ``share_polled`` and ``share_isolation_mid_turn`` run in
the team's simulator only in ``make test-full``, and the rows of the slot
length sweep (names ending in ``_s9`` to ``_s12``) only in ``make
test-full`` in both simulators.
``share_slow`` and ``share_slow_fence`` run in the team's simulator in
``make test``. The refill, answer room and allowance tests run in the
team's simulator in ``make test``, those without ``large`` in their names in
the small build.

5. Results
==========

5.1 Tests
---------

The tests were last run at the seeds of the test list on the design with
the pattern DMA, the scheduler's job side, weighted sharing and fencing, on
an 8-core machine shared with other work, at a load average of about 13. The verdicts, the
cycles run and the run times are listed below. Both simulators ran the same
number of cycles and printed the same figures in every test.

=======================  ==========  ==========  =======  ========  =========
Test                     Team sim    Verilator   Cycles   Team sim  Verilator
=======================  ==========  ==========  =======  ========  =========
``share_fair``           fail        fail        380,876  70 s      294 s
``share_isolation``      fail        fail        395,799  74 s      307 s
``share_weights``        pass        pass        353,756  66 s      273 s
``fence_power_vc``       pass        pass        125,476  30 s      103 s
``fence_hung_polled``    pass        pass        11,808   7 s       10 s
``fence_slow_axi``       pass        pass        76,304   19 s      60 s
``fence_mbist_long``     pass        pass        82,746   13 s      54 s
``fence_release``        pass        pass        26,773   12 s      18 s
``fence_lrc``            pass        pass        11,333   7 s       8 s
``fence_job_timer``      pass        pass        38,343   14 s      33 s
=======================  ==========  ==========  =======  ========  =========

The share tests, then a testbench of their own, were moved onto the
top-level harness, with a cell model on every SRAM and the links taken from
probes, and the tests of the design review findings were added. Every test
was run again in the team's simulator, on the same machine at a load average
of 50 to 95. The seven ``fence_`` tests of the table passed. ``share_fair``,
``share_isolation`` and ``share_weights`` were ended by the runner's limit
of 900 s, which the load made too short, and were run again with a limit of
3,600 s (``scripts/run_tests.py --timeout``). Then ``share_isolation`` and
``share_weights`` passed, the other clusters' rates moving by 0.59 to 0.87
percent at the fence, and ``share_fair`` failed its SCAN payload check
alone, with the same payload rate and shares as in the table of section 5.2.
The new tests are listed below. No test of the group was run in Verilator in
that round, because the load left no time for its build.

=========================  ==========  ==========  =======
Test                       Team sim    Verilator   Cycles
=========================  ==========  ==========  =======
``fence_slow_axi_1100``    pass        not run     54,904
``fence_lrc_load``         pass        not run     28,654
``share_deficit_cap``      pass        not run     44,413
=========================  ==========  ==========  =======

The Verilator build of the share tests before the move took 70 s of
verilation and 138 s of compilation on 2 cores. The team's simulator
compiles the design in every run, and its times include that. Earlier runs
of the same tests at a load average of about 22 took up to 190 s in the
team's simulator and 389 s in Verilator, within the runner's limit of 900 s.

5.2 Figures
-----------

The measured figures are listed below beside their targets.

==================================================  =================  ===============  ========
Figure                                              Measured           Target           Met
==================================================  =================  ===============  ========
Largest share error over 200,000 cycles, weights    0.1 %              3 %              yes
1 to 4 (``share_fair``)
Largest share error after a weight change           0.2 %              3 %              yes
(``share_weights``, 100,000 cycles)
SCAN payload rate, 8 clusters admitted              0.5387             0.8889           no
(``share_fair``)
Link utilisation (``share_fair``)                   0.6061             --               --
Reads in flight, memory model and ``PDMA_STATUS``   16                 16               yes
Fence time of a cluster that stops accepting        1,107 cycles       2,048 cycles     yes
(``share_isolation``)
Largest rate change of the other clusters           17.5 %             2 %              no
(``share_isolation``)
Fence time of a hung, polled scan host              1,110 cycles       2,048 cycles     yes
Fence time of a stalled scan job                    1,066 cycles       2,048 cycles     yes
(``fence_mbist_long``)
Fence time after power off behind a head            106 cycles         2,048 cycles     yes
Longest wait for pattern data, not fenced           1,259 cycles       over 1,024       yes
(``fence_slow_axi``)
MBIST run without a fence (``fence_mbist_long``)    81,929 cycles      over 51,200      yes
Release after power good, chain of 2,560 bits       2,568 cycles       2,560 or more    yes
Drain start after the job timer's start, from the   19,993 cycles      19,968 to        yes
``SCAN_SETUP`` (``fence_job_timer``)                                   20,008
Wait from the ``SCAN_SETUP`` to the first pattern   1,114 cycles       over 1,024       yes
data at a read latency of 1,100, not fenced
(``fence_slow_axi_1100``)
Two reloads of the 2,560-bit chain answered, not    5,331 cycles       over 5,120       yes
fenced (``fence_lrc_load``)
Host fence with a reload outstanding: FENCED ahead  2,562 cycles       above 0          yes
of the reload's answer (``fence_lrc_load``)
Longest run of packets to one cluster after a       1                  1                yes
6,000-cycle stall of its credits
(``share_deficit_cap``)
==================================================  =================  ===============  ========

Every share of ``share_fair`` lies within 0.1 percent of its target, and
before the stop of ``share_isolation`` within 0.2 percent.

5.3 Missed targets
------------------

The SCAN payload misses full link rate because every ``SCAN_DATA`` packet
takes about 15 link cycles for its 9 flits. The link carried 13,468 packets
in the window of ``share_fair``, with no idle cycle between a tail and the
next head, and with 6 idle cycles between head and tail in 12,794 of them and
3 in the others. The DMA offered a flit in every cycle of the window and the
scheduler offered a SCAN flit to the controller's network interface in every
cycle, which took one in 121,213 cycles and held the stream in 78,787. Of the
78,787 idle link cycles, 39,731 fell while the open packet's VC had 4 flits
without credit into router (0,0), and in the others its VC still had credit.

The rates of the other clusters rise by 17.2 to 17.5 percent when the
cluster of weight 4 is fenced. In the 100,000 cycles after the fence the link
shows each of the fenced cluster's 395 idle slots as exactly 16 idle cycles
between two packets, while its four packets of a visit had taken about 59
link cycles before the stop. Link utilisation drops from 0.6061 to 0.5692.
Both misses come from the pace of the link. A slot of the quantum's 36
cycles would still leave the other rates about 9 percent higher, because
each packet takes about 15 cycles and not 9.

5.4 Slot grid tests
-------------------

The tests below ran on the merged design at the reset ``S`` of 13 and the
seeds of the test list, in the team's simulator with ``make test-team
FULL=--full`` and in Verilator with ``make test-verilator COVERAGE=0``, with
``ONLY`` naming the tests. ``pace_fence_open``, ``pace_power_open`` and
``pace_same_cluster`` run at 9 (section 3). Both simulators ran the same
number of cycles and printed the same figures, except that ``pace_slot_rewrite``
saw 2 launches in the team's simulator and 1 in Verilator between the rewrite
to 12 and its read of the count. The verdicts are listed below.

=======================  ========  =========  =======  ===================================================
Test                     Team sim  Verilator  Cycles   Result
=======================  ========  =========  =======  ===================================================
``share_fair``           pass      pass       333,388  Every share within 0.1% of its target, payload
                                                       123,077 flits against 123,077 (8 every 13 cycles),
                                                       no slip in 15,860 launches
``share_isolation``      pass      pass       399,724  Others' rates moved by 0.26% at most, fenced 1,120
                                                       cycles after the stop, shares within 0.2%, no slip
                                                       in 14,406 launches
``share_weights``        pass      pass       313,468  Every share within 0.4% of its target, no slip in
                                                       12,175 launches
``share_polled``         pass      time-out   399,695  As ``share_isolation``, 775 reads each answered
                                                       once by tag, the one in flight at the stop 158
                                                       cycles after it, longest answer 424 cycles
                                                       against a bound of 2,363
``share_deficit_cap``    pass      pass       40,526   Longest run of packets to cluster 0 after the
                                                       stall 1, 76 of 308 packets to it in 4,000 cycles
``pace_fence_open``      pass      pass       54,397   Case reached at the first fence, fence time 48
                                                       cycles, 793 slips at 9, each off the grid
``pace_power_open``      pass      pass       54,636   Fenced 54 cycles after the power fell, 796 slips
                                                       at 9
``pace_same_cluster``    pass      pass       31,326   387 heads sent while the other SCAN VC held a
                                                       packet of the same cluster, 3,076 packets in
                                                       order, 1,536 slips at 9
``pace_slot_rewrite``    pass      pass       39,792   No slip at 13, 15 and 12, 150 slips at 9 with 150
                                                       launches off the grid (149 before the read)
``pace_slot_regs``       pass      pass       15,155
``pace_lone_cluster``    pass      pass       15,490   No slip in 769 launches
=======================  ========  =========  =======  ===================================================

On the first RTL of the slot grid, at a reset ``S`` of 11, every sharing test
slipped twice, and ``pace_slot_rewrite`` failed on the read race that section
2.1 describes. The rows of the slot length sweep that were run then, in the
team's simulator, give the figures below. The slips are those of the whole
test. The sweep was not run again on the merged design, and the reset value
was chosen from the sweep of Scheduler, section 11.4.

=====  ===================  =================  =================  ===============
``S``  Largest rate change  Slips, isolation   Slips, fair        Payload, fair
=====  ===================  =================  =================  ===============
9      1.60%                11,717             not run            not run
10     2.05%                5,464              not run            not run
11     0.22%                2                  2                  0.7273
12     0.24%                0                  0                  0.6667
=====  ===================  =================  =================  ===============

5.5 Not tested
--------------

A release written while a cluster is DRAINING is not tested. In every case
built here the drain lasts 2 to 103 cycles, and its start is known only
after the fact, so the cycle of the write cannot be placed in it. The JTAG
host makes no access outside ``pace_slot_regs``, and no test starts from
random register contents.

The ``fence_`` tests of the group and the rows of the slot length sweep
passed in Verilator on the merged design (``make test-verilator ...
COVERAGE=0 FULL=--full``, Verification Plan, section 2.1), and the
``fence_`` tests in the team's simulator. The sweep rows were not run in
the team's simulator on the merged design.

A slip in the cycle of an accepted ``SLOT_CTRL`` write, and a refused write
that leaves the slip count as it was, are not tested, because the tests
cannot place a write in a given cycle. The class of each slot is compared
with the reference model only in the windows of section 2.3. The turns
that hold a job's ``SCAN_SETUP``, the cycles between the stop and the fence
of ``share_isolation``, the weight change of ``share_weights`` and host
SCAN packets are not compared. In ``share_isolation_mid_turn`` the model's
fence is placed after the fenced cluster's last packet launched, which the
launch log gives, because the scheduler's fence output is not probed. The
cluster's last take is checked to come before its fence rise at the tile.

The slot sequence of a bound cluster accepts a packet or a held slot in
each of its slots, and the testbench does not see the end-to-end credits,
so it does not check that each held slot came at a moment when the cluster
had no SCAN credit. The scheduler's own assertion on held slots covers
that. A class held for want of answer room, a held host SCAN packet, a
held turn that starts with a ``SCAN_SETUP`` and the saturation and clear
of ``SLOT_IDLE`` are not tested by the tests of this group.

5.6 Slot sequence and ready phases
----------------------------------

The tests below ran with the slot grid model at the reset ``S`` of 13, in
the team's simulator with ``make test-team FULL=--full`` and in Verilator
with ``make test-verilator COVERAGE=0``, with ``ONLY`` naming the tests.
Their figures are listed below.

============================  ========  =========  =======  ==============================================
Test                          Team sim  Verilator  Cycles   Result
============================  ========  =========  =======  ==============================================
``share_fair``                pass      pass       333,388  15,363 slots of the window as the model's, each
                                                            turn of ``w`` slots, 122,904 payload flits
                                                            handed over and on the link against 122,904
``share_isolation``           pass      pass       399,724  7,671 slots before the stop and 7,686 after the
                                                            fence as the model's, with an idle run of 4
                                                            slots for each turn of cluster 15 after it.
                                                            Link payload 6 flits (Verilator 7) below the
                                                            model's after the fence
``share_isolation_mid_turn``  pass      pass       256,816  Fenced after 2 of the 4 packets of a turn, the
                                                            fence rising at the tile 4 cycles after the
                                                            write started. 7,688 slots through the fence
                                                            as the model's, the idle run placed at the
                                                            next arrival. Others' rates moved by 0.52% at
                                                            most, no slip. At the fence rise one SCAN
                                                            packet of cluster 15 was open, in the
                                                            controller NI
``pace_ready_phase``          pass      pass       15,890   No slip in 769 launches, every launch on a slot
                                                            start of the grid from reset, a take with the
                                                            lane idle at each of the 13 phases
============================  ========  =========  =======  ==============================================

In ``pace_ready_phase`` a packet taken with the lane idle 4 or more cycles
before a slot start was launched in that slot, 4 to 13 cycles after its
take, and one taken 1 to 3 cycles before it left that slot empty and was
launched in the next, 14 to 16 cycles after its take, without a slip. The
two simulators drew different random ready patterns for the chains, so the
takes fell on the phases in different numbers (between 8 and 68 a phase
with the lane idle), with the same cycle count and launches. The link's
payload count is read at the edge of a launch by another process than the
one that counts it, so the simulators can differ by a flit at each end of a
comparison, as in ``share_isolation``. Every other figure was the same in
both.

An earlier form of ``share_isolation_mid_turn`` wrote the fence right after
the first packet of the turn. It ran in both simulators, fenced after 1 of
the 4 packets, and 7,687 slots through the fence matched the model.
``pace_lone_cluster``, ``pace_slot_rewrite`` and ``fence_hung_polled`` were
run again in both simulators on the changed monitor and probe, and passed.

After the reads of ``+POLL`` were matched by tag and the open packet check
of ``+MID_TURN`` was added, ``share_polled``, ``share_isolation_mid_turn`` and
``pace_fence_open`` were run again in the team's simulator and passed with
the figures above. In Verilator ``share_isolation_mid_turn`` and
``pace_fence_open`` passed with the same figures, and ``share_polled``
failed on the runner's time-out of 900 s, busy on one core throughout
(878 s of processor time), before it printed a result. The other
tests of the group were not run again.

5.7 Held turns
--------------

The tests below ran on the design with held turns (Scheduler, section 6.2)
at the reset ``S`` of 13 and the seeds of the test list, in the team's
simulator with ``make test-team JOBS=2`` and ``ONLY`` naming the tests.
All but ``share_isolation_held`` ran first on the design before the
outcomes of a credit or a fence that meets a held slot were stated, and
all of them on the design after, with the same figures in both. Their
verdicts and figures are listed below.

========================  ========  =======  ================================================
Test                      Team sim  Cycles   Result
========================  ========  =======  ================================================
``share_fair``            pass      333,394  Every share within 0.1% of its target, payload
                                             123,077 flits against 123,077, 15,363 slots as
                                             the model's, no slip in 15,860 launches, no
                                             held slot
``share_weights``         pass      313,474  Every share within 0.4% of its target (0.2%
                                             after the weight change), no slip in 12,175
                                             launches, no held slot
``share_isolation``       pass      399,930  Others' rates moved by 0.11% at most, fenced
                                             1,120 cycles after the stop, shares within
                                             0.2%, 7,671 slots before the stop and 7,690
                                             after the fence as the model's, no slip in
                                             14,394 launches, 12 held slots between the
                                             stop and the fence
``share_isolation_held``  pass      399,930  7,671 slots before the stop as the model's with
                                             cluster 15 bound, others' rates moved by 0.17%
                                             at most, fenced 1,105 cycles after the stop,
                                             920 held slots in the whole run
``share_slow``            pass      325,856  15,400 slots as the model's, of which 3,080 of
                                             cluster 15 (1,517 held), every slot share equal
                                             to its weight share, ``SLOT_IDLE`` up by 1,517
                                             and equal to the sequence in each of 770
                                             rounds, no slip in 14,333 launches. After the
                                             write of ``SLOT_CTRL`` 0, then 76 held slots in
                                             39 rounds as the sequence
``share_slow_fence``      pass      333,430  Before the stop 7,700 slots as the model's, 758
                                             of the 1,540 of cluster 15 held and counted.
                                             Fenced 1,015 cycles after the stop. Others'
                                             rates moved by 0.00% over 200,200 cycles after
                                             the fence, 15,400 slots as the model's with idle
                                             runs of 4, no held slot counted, no slip in
                                             19,792 launches
========================  ========  =======  ================================================

``share_slow`` also ran in Verilator with ``make test-verilator
ONLY='^share_slow$' JOBS=2 COVERAGE=0`` and passed with the same figures, in
294 s of processor time after a build of 161 s of verilation and 366 s of
compilation. That run was made on the first of the two designs and before
the check of the ``SLOT_CTRL`` write was added. The other tests of the
table were not run in Verilator on either design.

``share_isolation`` and ``share_slow_fence`` read the cycle of the chains'
hold only once the harness has applied it, because the test process can
run before the harness in the falling edge that applies it and then read
the cycle of no hold. Both gave the figures above after this change.

Against the figures of section 5.4, the largest share errors of
``share_fair`` (0.1%) and ``share_weights`` (0.4%) and the fence time of
``share_isolation`` (1,120 cycles) are unchanged, and the largest rate
change of ``share_isolation`` fell from 0.26% to 0.11%. Cluster 15 of the
slow tests filled 50.7% of its slots with packets, and every other cluster
had the flit rate of its weight with every slot filled.

An earlier form of the two slow tests ran on the design before held
turns, where a cluster without a SCAN credit at its turn was passed. In
``share_slow_fence`` cluster 15 had 781 of the 1,536 slots that the model
gave it before the stop, and the other clusters' rates fell by 10.96%
after its fence, the loss that held turns remove.

5.8 Refill and answer room
--------------------------

The refill and answer room tests ran at the seeds of the test list on two
designs. The first is the design of release 1.1. The second adds the
refill that shares the staging slots by weight and the claims on the answer
room (Interface Specification, section 10.3). They ran in the team's
simulator with ``make test-team JOBS=3`` and ``ONLY='^share_(refill|room)'``,
and in Verilator with ``make test-verilator COVERAGE=0``. Their verdicts on
the first design are listed below, where Verilator printed the same figures
as the team's simulator. The answer room rows ran with the window of 12,000
cycles alone, before the window was made to grow.

============================  ========  =========  ======  ==================================================
Test                          Team sim  Verilator  Cycles  Result
============================  ========  =========  ======  ==================================================
``share_refill``              fail      fail       35,912  Shares 14.3%, 28.6%, 28.4% and 28.7% against 10%,
                                                           20%, 30% and 40%. Fenced 1,132 cycles after the
                                                           stop. Other rates moved by 39.9%, 30.0% and
                                                           7.7%, and the jobs of clusters 0 and 1 ended in
                                                           the window after the fence. No slip, 39 held
                                                           slots
``share_refill_large``        pass      pass       37,277  Every share within 0.6% of its target, fenced
                                                           1,083 cycles after the stop, other rates moved
                                                           by 0.70% at most, 3 slips, 18 held slots
``share_refill_large_four``   fail      fail       35,916  As ``share_refill``, fenced after 1,136 cycles,
                                                           1 slip
``share_room``                fail      fail       15,462  Shares 4.8%, 18.1%, 32.0% and 45.2% against 10%,
                                                           20%, 30% and 40%, every cluster launching, 550
                                                           held slots
``share_room_large``          fail      fail       15,760  Shares of 5.2%, 9.5%, 15.2%, 22.7%, 2.0%, 9.3%,
                                                           15.1% and 21.1% against 5%, 10%, 15% and 20%
                                                           twice, six of them missed, 544 held slots
============================  ========  =========  ======  ==================================================

With the growing window, ``share_room`` and ``share_room_large`` also failed
on the first design, in the team's simulator. ``share_room`` measured 18,330
cycles with shares of 6.8%, 16.7%, 32.7% and 43.8%, and
``share_room_large`` 54,080 cycles with cluster 4 at 2.3% against 5% and
five shares missed.

The verdicts of the refill tests on the second design are listed below,
with the wall time of the team's simulator, compile included. Verilator
printed the same figures. Its runs took at most 48 s after builds of 396 s
(small) and 544 s (large) of processor time.

============================  ========  =========  ======  =====  ==================================================
Test                          Team sim  Verilator  Cycles  Wall   Result
============================  ========  =========  ======  =====  ==================================================
``share_refill``              pass      pass       35,857  5 s    Every share on its target, fenced 1,077 cycles
                                                                  after the stop, no rate change, no slip, 38
                                                                  held slots
``share_refill_large``        pass      pass       37,371  26 s   Every share within 0.1%, fenced after 1,151
                                                                  cycles, other rates moved by 0.13% at most, 3
                                                                  slips, 19 held slots
``share_refill_large_four``   pass      pass       35,865  45 s   Every share within 0.1%, fenced after 1,091
                                                                  cycles, other rates moved by 0.12% at most, 2
                                                                  slips
============================  ========  =========  ======  =====  ==================================================

``share_refill`` passed with every share on its target and no rate change
when the four jobs were posted at once, because the staging slots were then
split evenly while the buffer filled. The test therefore posts the jobs one
by one. ``share_refill_large`` passes on both designs, because its round of
220 cycles leaves time for the reads of a turn to land before the next turn
of the same cluster.

``share_room_sixteen`` ran in the team's simulator at seed 197 on the
design with claims that dropped a head claim whose cluster had no packet
offered, and on the design before that rule. Both runs passed with the same
figures, and Verilator printed them too on the first of them. The test
therefore does not show the stop of all jobs with 16 clusters at weight 1
(design review, W1). A run of 16 spans (49,920 cycles) on the design before
the rule did not stop either. ``share_room_sixteen_staged``, which posts the
jobs one by one, passed on the design with that rule in the team's simulator, and
on the design before the rule every cluster stopped launching once the job
of cluster 13 was posted, so it shows the stop.

The figures of the run are given in the table below.

==================================  ==============================================
Figure                              Value
==================================  ==============================================
Cycles, whole test                  16,446
``SCAN_DATA`` packets per span      3 or more for every cluster
Packets per cluster, 4 spans        15
Share of every cluster              6.25%
Slips and held slots                0 and 882
Wall time, team's simulator         42 s to 49 s, compile included
Verilator                           17 s run after a build of 583 s
==================================  ==============================================

The answer room tests ran at the seeds of the test list on the design that
carries a data packet's SCAN credit in its last ``SCAN_RESULT`` when the
packet's last slice ends a window (Interface Specification, section 7).
``share_room_l2`` and ``share_room_l2_large_four`` ran on the design that
also held each answer room claim in a register of its cluster, in the
team's simulator with ``make test`` and
``ONLY`` naming the test. The other rows, and the Verilator runs, are from
the design before the claims were held in registers. They ran in the
team's simulator with ``make test-team JOBS=1 THREADS=1``, and
``share_room_l2`` and ``share_room_l2_large`` also in Verilator with ``make
test-verilator JOBS=1 COVERAGE=0``, which printed the same figures as the
team's simulator. The verdicts are listed below, with the wall time of the
team's simulator, compile included.

==============================  ========  =========  ======  =====  ==================================================
Test                            Team sim  Verilator  Cycles  Wall   Result
==============================  ========  =========  ======  =====  ==================================================
``share_room``                  pass      not run    16,224  5 s    12,870 cycles, every share within 0.9%, 606 held
                                                                    slots
``share_room_l2``               pass      pass       15,444  4 s    12,090 cycles, shares 10.0%, 20.0%, 30.0% and
                                                                    40.0% with 93, 186, 279 and 372 ``SCAN_DATA``
                                                                    packets, no held slot, no slip, link
                                                                    utilisation 0.6923
``share_room_l2_large``         pass      pass       16,752  15 s   13,000 cycles, every share on its target, 1,000
                                                                    ``SCAN_DATA`` packets, no held slot, every launch
                                                                    gap 13 cycles
``share_room_l2_large_four``    pass      pass       15,444  22 s   12,090 cycles, the figures of ``share_room_l2``
``share_room_large``            pass      not run    55,752  29 s   52,000 cycles, every share on its target, 3,163
                                                                    held slots
==============================  ========  =========  ======  =====  ==================================================

The Verilator runs of ``share_room_l2`` and ``share_room_l2_large`` took
8 s and 16 s after builds of 384 s (small) and 545 s (large) of processor
time on one core, the large verilation alone 156 s and 15 GB. On the RTL with
the claims held in registers ``make test-verilator`` ran ``share_room_l2_large_four`` (13.7 s),
``share_room_sixteen_staged`` (23.7 s) and ``path_test_mode_large``
(13.2 s) from one large build of 541 s of processor time, and all three
passed.

Before the SCAN credit was carried in a result, ``share_room_l2`` failed in
both simulators on the first and second designs with shares of 10.4%,
20.9%, 31.3% and 37.4% and 47 held slots. Clusters 0 to 2 sent 93, 186 and
279 packets in 93 rounds, one a round for each unit of weight, and cluster
3 sent 333 of the 372 that its weight gives. Most of the 39 missing slots
were not held, which fits a cluster that the round robin passes with no
packet ready, so the round is shortened for the others (section 10.4).
Before the change ``share_room_l2_large_four`` failed in the team's
simulator with shares of 11.1%, 22.3%, 33.3% and 33.3% (cluster 3 16.8% off
its target), 93, 186, 278 and 278 packets and 114 held slots.
``share_room_l2_large`` passed then too, over 13,260 cycles with every share
within 0.8% of its target, 22 held slots and launch gaps of up to 78
cycles, so it does not show the loss. ``share_room_l2_large_four`` is the
large-build test that does.

5.9 Fence while the answer room binds
-------------------------------------

The fence tests of the answer room ran at the seeds of the test list on the
design that shared the answer room by claims alone, in the team's simulator with ``make test
ONLY='share_room_fence' JOBS=2 COVERAGE=0``. ``share_room_fence`` also ran
in Verilator with ``make test-verilator ONLY='share_room_fence\b'
COVERAGE=0`` and printed the same figures, in 22.5 s after a build of
415 s of processor time. The large-build rows were not run in
Verilator. The verdicts are listed below, with the wall time of a run in the
team's simulator from its compiled image.

==============================  ========  ======  =====  ==================================================
Test                            Team sim  Cycles  Wall   Result
==============================  ========  ======  =====  ==================================================
``share_room_fence``            fail      45,209  7 s    Shares within 0.4% before the stop, fenced 1,086
                                                         cycles after it, other rates up by 34% to 100%
``share_room_fence_c2``         fail      45,433  7 s    Fenced after 1,045 cycles, cluster 3 up by 25%,
                                                         clusters 0 and 1 unchanged
``share_room_fence_c0``         pass      45,409  6 s    Fenced after 1,132 cycles, other rates moved by
                                                         0.17% at most
``share_room_fence_l2``         pass      45,209  6 s    No held slot in any window, fenced after 1,087
                                                         cycles, no rate moved
``share_room_fence_large``      fail      43,191  31 s   Fenced after 1,590 cycles, every other rate up by
                                                         33%
``share_room_fence_large_c4``   fail      23,343  25 s   Fenced after 2,032 cycles, other rates up by 29%
                                                         to 34%
==============================  ========  ======  =====  ==================================================

Every failing row fails on its rate check alone. No launch slipped, no job
ended in a span and every stopped job ended FENCED. The launch rates of the
failing rows are given in the table below, in payload flits per cycle and
by cluster from cluster 0, with the held slots of ``SLOT_IDLE`` in a window
before the stop and in one after the fence.

==============================  ==============================  ==============================  ================
Test                            Before the stop                 After the fence                 Held slots
==============================  ==============================  ==============================  ================
``share_room_fence``            0.0308, 0.0615, 0.0922, 0.1231  0.0615, 0.1231, 0.1231, fenced  234 to 236, 47
``share_room_fence_c2``         0.0308, 0.0615, 0.0922, 0.1231  0.0308, 0.0615, fenced, 0.1538  234 to 236, 141
``share_room_fence_large``      0.0077, 0.0154, 0.0231, 0.0308  0.0103, 0.0205, 0.0308, 0.0410  466 to 467,
                                0.0077, 0.0154, 0.0231, 0.0308  0.0103, 0.0205, 0.0308, fenced  329 to 331
``share_room_fence_large_c4``   0.0077, 0.0159, 0.0234, 0.0308  0.0103, 0.0205, 0.0308, 0.0412  463, 391
                                0.0077, 0.0154, 0.0231, 0.0308  fenced, 0.0205, 0.0297, 0.0410
==============================  ==============================  ==============================  ================

In the large build a cluster of weight ``w`` launches ``w`` packets every 4
rounds before the fence and every 3 rounds after it. After the fence of
cluster 3 in the small build, clusters 1 and 2 run at the same rate although
their weights are 2 and 3.

The same test was also run with other parameters, outside the test list.
With chains of 2 cells in the large build (cluster 7 stopping) and chains of
4 cells in the small one (cluster 3 stopping), no rate moved. In the large
build with chains of 1 cell, the stop of cluster 3 at 24,000 cycles moved
every other rate by 33%, and that of cluster 7 at 12,000 cycles by 29% to
33%.

The fence time of a weight-1 cluster of the large build depends on where
its stop falls between its launches, because its scan timer runs only while
one of its packets is uncredited, and it launches one packet in about 1,040
cycles. ``share_room_fence`` with the parameters of
``share_room_fence_large_c4`` was run with ``+STOP_AT`` from 11,300 to
12,900 cycles. The fence time fell by about one cycle for each cycle of
later stop, and rose by about 1,000 cycles where the stop came just after
the credit of the cluster's last packet, so that the timer waited for its
next launch. It was 1,692 cycles at a stop 11,300 cycles after the posts,
1,081 at 11,981, 2,045 at 11,982, 2,049 at 11,983 and 1,132 at 12,900. At
11,983 the fence missed the target of 2,048 cycles by one cycle. That run is
not a row of the test list, because the phase that it needs moves with any
change of the scheduler.

5.10 Answer allowance
---------------------

The answer room rows ran with the allowance check of section 2.4 in the
team's simulator, with ``make test JOBS=2 COVERAGE=0`` and ``ONLY`` naming
the rows, at the seeds of the test list. They ran on two designs. The first
shares the answer room by claims alone. The second adds the answer
allowance of the Interface Specification, section 10.3, to the claims. The verdicts are
listed below, with the window of the second design.

==============================  ===========  =========  ======  ==============================================
Test                            Claims only  Allowance  Window  Result on the design with the allowance
==============================  ===========  =========  ======  ==============================================
``share_room``                  fail         pass       122     50, 99, 149 and 198 packets against 49.6,
                                                                99.1, 148.7 and 198.2. 724 held slots
                                                                against 724.4
``share_room_l2``               fail         pass       93      76, 151, 227 and 303 packets against 75.6,
                                                                151.1, 226.7 and 302.2. 173 held slots
                                                                against 174.4
``share_room_l2_large``         fail         pass       61      50, 99, 149 and 198 packets twice over
                                                                against 49.6, 99.1, 148.7 and 198.2. 228
                                                                held slots against 228.8
``share_room_l2_large_four``    fail         pass       93      The figures of ``share_room_l2``
``share_room_large``            fail         pass       123     50, 100, 150 and 200 packets twice over
                                                                against 50.0, 99.9, 149.9 and 199.9. 1,461
                                                                held slots against 1,460.6
``share_room_sixteen``          pass         pass       60      19 to 21 packets a cluster against the bound
                                                                of 24.4, 635 held slots, not judged
``share_room_sixteen_staged``   pass         pass       60      20 or 21 packets a cluster, 635 held slots,
                                                                not judged
==============================  ===========  =========  ======  ==============================================

The window is given in rounds. No launch slipped in any row, and on both
designs the held slots matched the slots less the packets seen on the link
within 2. On the design with claims alone the packets followed the answer
room instead of the allowance. ``share_room`` sent 50, 99, 148 and 198
packets in 99 rounds against 40.2, 80.4, 120.7 and 160.9, and held 497
slots against 587.8. ``share_room_l2`` and ``share_room_l2_large_four`` sent
a packet in every slot, 93 a round for each unit of weight against 75.6,
with no held slot against 174.4, and ``share_room_l2_large`` likewise in 50
rounds. ``share_room_large`` fell short of the allowance, with 50, 100, 150
and 200 packets in 200 rounds against 81.2, 162.5, 243.8 and 325.0, and
3,000 held slots against 2,375.

A small-build row took 2 s to 7 s of wall time and a large-build row 16 s
to 21 s, the compile of the large build included. ``share_room`` also ran
in Verilator on the design with the allowance, with ``make test-verilator
COVERAGE=0``, and passed with the figures of the team's simulator after a
build of 444 s of processor time.

5.11 Answer room without claims
-------------------------------

The claims were then removed, so that a packet within its allowance is sent
when the free entries cover its count and is held otherwise, and a slot's
own ``S`` now counts towards its packet (Interface Specification, section
10.3). The answer room rows, their fence rows included, ran on that design
at the seeds of the test list in the team's simulator, with ``make test
ONLY='(share_|job_|path_|pace_|fence_).*' JOBS=4 COVERAGE=0``. Every row of
that run passed except ``share_room_fence_large_c4``. The verdicts of the
answer room rows are listed below, with the allowance check of section 2.4.

==============================  ======  ======  ==================================================
Test                            Result  Window  Figures
==============================  ======  ======  ==================================================
``share_room``                  pass    122     Shares within 0.8%. 50, 99, 149 and 198 packets
                                                against 49.6, 99.1, 148.7 and 198.2, 724 held
                                                slots against 724.4
``share_room_l2``               pass    93      Shares within 0.4%. 76, 151, 227 and 303 packets
                                                against 75.6, 151.1, 226.7 and 302.2, 173 held
                                                slots against 174.4
``share_room_l2_large``         pass    61      Shares within 0.8%. Packets within one of 49.6,
                                                99.1, 148.7 and 198.2 twice over, 229 held slots
                                                against 228.8
``share_room_l2_large_four``    pass    93      The figures of ``share_room_l2``
``share_room_large``            pass    122     Shares within 0.9%. Packets within one of 49.6,
                                                99.1, 148.7 and 198.2 twice over, 1,449 held
                                                slots against 1,448.8
``share_room_sixteen``          pass    60      At least 6 packets of every cluster in each span,
                                                24 or 25 a cluster against the bound of 24.4, 570
                                                held slots, not judged
``share_room_sixteen_staged``   pass    60      At least 5 packets of every cluster in each span,
                                                24 or 25 a cluster, 571 held slots, not judged
==============================  ======  ======  ==================================================

The window is given in rounds. No launch slipped in any row. The 16-cluster
rows now reach the allowance's count, where the design with claims sent 19
to 21 packets a cluster. The fence rows are listed below.

==============================  ======  =========  ===========  ==============================
Test                            Result  Fenced     Worst rate   Largest share error before the
                                        after      change       stop
==============================  ======  =========  ===========  ==============================
``share_room_fence``            pass    1,059      0.81%        0.3%
``share_room_fence_c2``         pass    1,135      0.74%        0.3%
``share_room_fence_c0``         pass    1,073      0.09%        0.3%
``share_room_fence_l2``         pass    1,061      0.00%        0.3%
``share_room_fence_large``      pass    1,075      1.17%        not judged
``share_room_fence_large_c4``   fail    1,250      5.33%        not judged
==============================  ======  =========  ===========  ==============================

No launch slipped in any fence row, and every stopped job ended FENCED. In
``share_room_fence_large_c4`` cluster 0 (weight 1) sent 11 packets between
its turn starts in the window before the stop and 12 in the window after
the fence, cluster 1 24 and 24 with a change of 3.10%, and cluster 5 24 and
25 with 3.82%. A cluster on chains of 1 cell fills 13 of every 32 of its
slots at ``S = 13``, so the one window of 31 rounds on each side holds
about 12.6 packets of a weight-1 cluster, and one packet is 8% of its rate.
The held slots of the windows were 371 before the stop against the 368 that
the allowance gives, and 349 after the fence against 349.7. The same test
was run outside the test list with the stop of cluster 4 at 12,260 and
12,520 cycles, one and two rounds later. It failed in both, with worst
changes of +3.10% (cluster 5) and -3.17% (cluster 5), so the change takes
either sign with the phase of the stop.

5.12 Exact allowance
--------------------

The answer room rows and the allowance tests ran with the comparison of
section 2.5 in the team's simulator, with ``make test JOBS=2 COVERAGE=0``
and ``ONLY='^share_(room|allow)'``, at the seeds of the test list, on three
designs. The first tests the allowance before it adds the slot's ``S`` and
shares a short answer room by claims. The second has no claims and counts
a slot's own ``S`` towards its packet, but adds ``S`` at every held slot.
The third is the current design, where a held slot adds ``S`` only while
its packet is beyond the allowance (Interface Specification, section
10.3). The verdicts of the allowance tests are listed below, with the
number of differing slots in brackets.

=========================  ==========  ==========  ==========  ======  ===========================================
Test                       First       Second      Current     Cycles  Result on the current design
=========================  ==========  ==========  ==========  ======  ===========================================
``share_allow_slot``       fail (8)    pass        pass        19,965  1,182 slots, 1,154 judged exactly. 15, 19
                                                                       and 16 packets of cluster 0 against 15.4,
                                                                       18.8 and 16.3 at ``S`` of 13, 15 and 13,
                                                                       every other cluster within 0.5
``share_allow_mix``        pass        pass        pass        17,730  1,198 slots, 1,192 judged exactly. Slot
                                                                       shares of 0.1002, 0.2003, 0.2988 and
                                                                       0.4007, no held slot on chains of 3 or 16
                                                                       cells, 45 and 180 packets on chains of 1
                                                                       and 2 cells against 45.0 and 180.0
``share_allow_wait``       fail (1)    fail (1)    pass        15,142  16 slots of cluster 0 held with its packet
                                                                       within the allowance, highest allowance
                                                                       31, one packet after the wait from an
                                                                       allowance of 21
``share_allow_new_job``    fail (2)    pass        pass        9,072   Both jobs of cluster 3 start with their
                                                                       ``SCAN_SETUP``. The first job of 9 data
                                                                       packets takes 23 slots, 13 of them held,
                                                                       and leaves an allowance of 7
=========================  ==========  ==========  ==========  ======  ===========================================

Each difference on the earlier designs is the one that their rule
predicts. In ``share_allow_slot`` the first design differs once for each
cluster after each write. At its first slot of 15 cycles it held a packet
that the allowance of 18 and the new ``S`` cover, and after the return to
13 it sent a packet with an allowance of 17 that the new ``S`` does not
cover. In ``share_allow_new_job`` the first design placed a held slot
before each ``SCAN_SETUP`` (slots 15 and 123). In ``share_allow_wait`` the
slots held for credits raised the allowance on both earlier designs, and
cluster 0 sent 6 packets in a row once its chains were ready again, where
the rule gives one. The first of them beyond the allowance (slot 527, cycle
10,072, allowance 2) is the difference counted, and the run check fails
as well.

Every answer room row of up to 8 clusters had no differing slot on the
current design. The slots compared are listed below, with the slots judged
exactly and the held slots. The slots of a fenced cluster are idle and are
not judged.

==============================  ==================  ===============  ===============  =========
Test                            Window              Slots            Judged exactly   Held
==============================  ==================  ===============  ===============  =========
``share_room``                  Answer room         1,201            1,173            713
``share_room_l2``               Answer room         926              902              172
``share_room_l2_large``         Answer room         1,218            1,179            228
``share_room_l2_large_four``    Answer room         926              902              172
``share_room_large``            Answer room         2,429            2,377            1,443
``share_room_fence``            Before, after       1,274, 1,261     1,246, 734       757, 449
``share_room_fence_c2``         Before, after       1,274, 1,279     1,246, 878       757, 532
``share_room_fence_c0``         Before, after       1,274, 1,265     1,246, 1,119     757, 677
``share_room_fence_l2``         Before, after       1,275, 1,274     1,256, 751       239, 144
``share_room_fence_large``      Before, after       1,268, 1,272     1,203, 988       751, 606
``share_room_fence_large_c4``   Before, after       631, 623         574, 544         375, 353
==============================  ==================  ===============  ===============  =========

On the second design these rows had no differing slot either. On the
first design they had none apart from the windows after the fence of
``share_room_fence_large`` (189 slots) and ``share_room_fence_large_c4``
(116), where the claims set the rates. ``share_room_sixteen`` and
``share_room_sixteen_staged`` print that they are not compared. Every row
passed on the current design, ``share_room_fence_large_c4`` included. A
small-build row took 2 s to 8 s of wall time and a large-build row 9 s to
18 s, with other runs sharing the machine.

The four allowance tests also ran in Verilator on the current design, with
``make test-verilator ONLY='share_allow_' COVERAGE=0``. They passed with
the figures of the team's simulator, in 5 s to 10 s each after a build of
423 s of processor time, whose verilation alone allocated 17.6 GB. The
answer room rows were not run in Verilator with the comparison.

5.13 Slowed cluster
-------------------

The slow-down rows ran at the seeds of the test list on the current design,
where each cluster has 16 answer entries of its own (Interface
Specification, section 10.3), in the team's simulator with ``make test-team
ONLY='^share_room_slow' JOBS=2``. Every row passed. The scan rates in
slices a cycle before and after the slow-down are listed below, by cluster
from cluster 0, with the slowed cluster's rate marked (s). The wall times
include the compile, with other runs sharing the machine.

=============================  ======  =====  ===============================  ======================================
Test                           Cycles  Wall   Before                           After
=============================  ======  =====  ===============================  ======================================
``share_room_slow``            25,338  38 s   0.0250, 0.0500, 0.0750, 0.1000   0.0250, 0.0500, 0.0750, 0.0087 (s)
``share_room_slow_c1``         25,362  41 s   0.0250, 0.0500, 0.0750, 0.1000   0.0250, 0.0375 (s), 0.0750, 0.1000
``share_room_slow_c0``         25,362  8 s    0.0250, 0.0500, 0.0750, 0.1000   0.0250 (s), 0.0500, 0.0750, 0.1000
``share_room_slow_l2``         25,362  15 s   0.0500, 0.1000, 0.1500, 0.2000   0.0500, 0.1000, 0.0132 (s), 0.2000
``share_room_slow_large``      46,354  186 s  0.0125, 0.0250, 0.0375, 0.0500,  0.0125, 0.0250, 0.0375, 0.0136 (s),
                                              0.0125, 0.0250, 0.0375, 0.0500   0.0125, 0.0250, 0.0375, 0.0500
``share_room_slow_large_c7``   46,354  190 s  0.0125, 0.0250, 0.0375, 0.0500,  0.0125, 0.0250, 0.0375, 0.0500,
                                              0.0125, 0.0250, 0.0375, 0.0500   0.0125, 0.0250, 0.0375, 0.0303 (s)
``share_room_slow_large_l2``   46,366  252 s  0.0250, 0.0500, 0.0750, 0.1000,  0.0250, 0.0500, 0.0454 (s), 0.1000,
                                              0.0250, 0.0500, 0.0750, 0.1000   0.0250, 0.0500, 0.0750, 0.1000
=============================  ======  =====  ===============================  ======================================

No other cluster's rate moved, and each launched the same number of
``SCAN_DATA`` packets in both windows. Every window followed the exact
allowance with no differing slot, so the slowed cluster kept its weight's
slots of every round, filled or held. No launch slipped and no slowed
cluster was fenced. In ``share_room_slow_c0`` the ready cycles of cluster 0
still cover its allowance, so its own rate did not fall either.

The four small-build rows also ran in Verilator with ``make test-verilator
ONLY='^share_room_slow(_c1|_c0|_l2)?$' JOBS=1 COVERAGE=0``, in 20 s to 22 s
each after a build of 998 s of processor time. They passed, and every
figure of the other clusters was that of the team's simulator. The slowed
clusters shifted 0.0096, 0.0350, 0.0254 and 0.0145 slices a cycle after the
slow-down, because their ready cycles are drawn differently. The
large-build rows were not run in Verilator.
