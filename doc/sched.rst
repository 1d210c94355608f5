=========================
hw_sched test scheduler
=========================

1. Design
=========

hw_sched is the controller side of the test scheduler. It turns packets that
the hosts stage in their injection registers into packets on the
controller's injection link, keeps the end-to-end credits, completion-queue
reservations and outstanding commands of every cluster, consumes every
inbound CTRL message at link rate and keeps the completion queue that the
hosts read.

Each host (JTAG and APB) stages one packet in its own 18 words and commits
it with a write to ``INJ_COMMIT``. A committed packet is copied into the
host's pending slot, so the host can stage its next packet while the first
one waits. Every cycle each cluster offers at most one candidate packet,
chosen among the pending packets that target it and are eligible. One
round-robin arbiter over all clusters picks a whole packet, and the
streamer sends it flit by flit to the controller NI. The credit, the
reservation and the outstanding command are taken in the cycle in which the
packet is chosen, so the next cycle's choice already sees them.

Inbound messages are reassembled in one register stage and decoded into a
message that reaches every cluster's state and the completion queue in the
next cycle. Credits are added, reservations are charged or given back, and
every answer is queued.

The unit is split into the modules listed below.

=======================  ===================================================================
Module                   Contents
=======================  ===================================================================
``hw_sched``             Unit top, cluster arbiter, host turn, interrupt events
``hw_sched_regs``        Register decode, answer register, ``PROGRESS_TIMEOUT``
``hw_sched_host``        Staging, commit check and pending packet of one host
``hw_sched_cluster``     Credits, outstanding commands, uncredited SCAN packets and
                         candidate of one cluster
``hw_sched_stream``      Packet streamer with a registered output flit
``hw_sched_sink``        Inbound CTRL reassembly and message decode
``hw_sched_cq``          Completion queue (``hw_fifo``), reservation total, free count,
                         error counts
``hw_sched_pkg``         Sizes, pending-packet descriptor, message and register formats
=======================  ===================================================================

2. Ports
========

The ports of hw_sched are listed below. All are synchronous to ``clk_i``.
``MeshX`` and ``MeshY`` take the build's values, and ``Clusters`` is their
product.

=================  ====  =================================  =================================================
Port               Dir   Type                               Description
=================  ====  =================================  =================================================
``clk_i``          in    logic                              Fabric clock, 360 MHz
``rst_ni``         in    logic                              Reset, asynchronous assert, synchronized release
``reg_req_i``      in    ``reg_req_t``                      Register request for the window 0x100 to 0x4FF
``reg_rsp_o``      out   ``reg_rsp_t``                      Answer in the cycle after the request, from a flop
``lock_owner_i``   in    ``host_e``                         Current lock owner
``tx_valid_o``     out   logic [3:0]                        Packet stream to the controller NI, per VNET
``tx_ready_i``     in    logic [3:0]                        NI takes the flit
``tx_flit_o``      out   ``pkt_flit_t`` [3:0]               Flit, from a flop
``rx_valid_i``     in    logic [3:0]                        Inbound stream from the controller NI
``rx_ready_o``     out   logic [3:0]                        CTRL high from the first cycle after reset
``rx_flit_i``      in    ``pkt_flit_t`` [3:0]               Inbound flit
``pwr_ok_i``       in    logic [C-1:0]                      Synchronized cluster power good
``chain_loaded_i`` in    logic [C-1:0]                      Repair chain of each cluster loaded (from the LRCs)
``fence_o``        out   logic [C-1:0]                      Fence to the cluster NIs, zero in this release
``irq_event_o``    out   logic [7:0]                        Bit 0 level, bit 3 pulse (section 3.2)
=================  ====  =================================  =================================================

Only the CTRL and SCAN entries of ``tx_valid_o`` are ever set. Only
``rx_ready_o[VNET_CTRL]`` is set, because no other virtual network carries
traffic to the controller. While ``rst_ni`` is low no transfer is accepted
on any port, ``tx_valid_o`` is low and ``reg_rsp_o`` is zero.

3. Registers
============

3.1 Register map
----------------

The registers of the scheduler window are listed below. Reads are allowed
to both hosts. ``INJ_DATA`` and ``INJ_STATUS`` show the staging and state
of the host that reads them. Every write other than ``INJ_COMMIT`` takes
effect only when it comes from the lock owner.

==========  ======================  ====  ===============================================================
Address     Name                    Type  Contents
==========  ======================  ====  ===============================================================
0x100       ``SCHED_STATUS``        RO    [5:0] completion entries reserved, [15:8] answers without a
                                          reservation, [23:16] answers dropped (both saturate at 255)
0x104       ``PROGRESS_TIMEOUT``    RW    [15:0] progress timeout in cycles, reset 1,024
0x200+4i    ``INJ_DATA[i]``         RW    Staged word ``i`` of 18 of the reading or writing host, reset 0
0x280       ``INJ_COMMIT``          WO    [3:0] length in flits, [6:5] VNET
0x284       ``INJ_STATUS``          RO    [0] pending, [1] error, [15:8] packets injected (wraps)
0x300       ``CQ_STATUS``           RO    [5:0] entries in the completion queue
0x304       ``CQ_FIELDS``           RO    Oldest entry: head fields (read data for ``RD_DATA``)
0x308       ``CQ_INFO``             RO    Oldest entry: [4:0] type, [15:8] tag, [27:24] cluster
0x30C       ``CQ_DATA``             RO    Oldest entry: tail bits [31:0] of a two-flit message, else 0
0x310       ``CQ_POP``              WO    Any write by the lock owner removes the oldest entry
0x400+4c    ``CL_STATUS[c]``        RO    [0] pwr_ok, [1] fenced, [4:2] CTRL credits, [7:5] SCAN credits,
                                          [11:8] units with a command outstanding, bit ``unit_e``,
                                          [12] the cluster's repair chain is loaded
==========  ======================  ====  ===============================================================

The answer to each access follows the rules below.

* An address that is not in the map, not word aligned, or a ``CL_STATUS``
  index at or above ``Clusters`` answers with ``error`` and changes nothing.
  The addresses 0x108, 0x10C, 0x480 to 0x4BF and 0x4C0 to 0x4FF are kept
  for the power budget, the host weight, the cluster weights and the
  cluster controls, and are unmapped in this release.
* A write from a host that does not own the lock answers with ``error`` and
  changes nothing.
* A write to a read-only register is ignored without error, and a read of a
  write-only register returns zero.
* Reads of ``CQ_FIELDS``, ``CQ_INFO`` and ``CQ_DATA`` return zero while the
  queue is empty, and ``CQ_POP`` on an empty queue does nothing.
* A refused commit answers with ``error`` (section 4.2).

3.2 Interrupt events
--------------------

Bit 0 of ``irq_event_o`` is high while the completion queue holds an entry.
Bit 3 is high for one cycle, in the cycle after a refused commit. All other
bits are zero in this release.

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

5. Choice and injection
=======================

5.1 Eligibility
---------------

A pending packet that has not yet been chosen is eligible when all of the
following hold in the current cycle:

* its cluster holds an end-to-end credit for its VNET,
* its reservation is at most the free count of the completion queue, which
  is the queue depth (32) less the entries queued and reserved,
* for a CTRL packet, no command is outstanding for its unit in that cluster.

Each cluster offers one candidate. When both hosts have an eligible packet
for the same cluster, the host after the one last chosen goes first.

5.2 Cluster arbiter
-------------------

One round-robin arbiter (``hw_rr_arb``) over all clusters chooses a
candidate whenever the streamer can take a packet. There is a single level
of arbitration even for 16 clusters. The free count is a register that is
computed from the next-state queue count and reservation total, so the
eligibility logic reads only flops. When a packet is chosen, in the same
cycle:

* its cluster spends one credit of its VNET,
* its reservation is added to the reservation total,
* for CTRL, its unit is marked outstanding with the reservation as the
  entries left for that command,
* for SCAN, the reservation is pushed into the cluster's window of
  uncredited SCAN packets (4 entries, one per SCAN credit).

A chosen packet is always sent whole.

5.3 Streamer
------------

The streamer holds the chosen packet and a registered output flit. It loads
the next flit whenever the output is empty or the NI takes the current one,
so a packet goes out at one flit per cycle while the NI is ready. A new
packet can be chosen in the cycle in which the last flit of the previous one
is loaded, so packets follow each other without an idle cycle. Flits of a
packet never interleave with another packet on any VNET.

5.4 Later classes
-----------------

The host class is the only source of packets in this release. The pattern
DMA's test jobs will become a second class of candidate inside
``hw_sched_cluster``, next to the host class, with their own admission under
the shift-power budget. Weighted deficit round robin will replace the
cluster arbiter, with the per-cluster deficit counters beside it and the
host class weight in the register kept at 0x10C. The fence, drain and
timeout state machine of each cluster belongs in ``hw_sched_cluster``, where
a fenced cluster offers no candidate and drives its ``fence_o`` bit.

6. Completion sink
==================

6.1 Decode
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
``HEARTBEAT``      Consumed. Not queued.
``SCAN_RESULT``    Queued, charged to the cluster's uncredited SCAN packets
``COMPL``          Queued. Unit SCAN is charged to the uncredited SCAN packets,
                   every other unit to that unit's command, as a final answer.
``RD_DATA``        Queued, charged to the REGS command as a final answer
``MBIST_FAIL``     Queued, charged to the MBIST command
Any other type     Queued without a reservation
=================  ================================================================

A message from a source that is not a cluster of the build changes no
cluster state. Its answer is queued without a reservation and with cluster
field 0.

6.2 Reservation rules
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
its entries left. The SCAN credits of a ``CREDIT`` close at most as many
packets as are uncredited.

Credits beyond the NI queue depth of 4 are capped at 4. Both cases are
protocol errors that an assertion reports.

6.3 Answers without a reservation
---------------------------------

An answer that finds no reservation is counted in ``SCHED_STATUS[15:8]``.
It is queued only while more than 9 entries are free, so that a packet
chosen in the same cycle, which may reserve 9, still finds its room. An
answer that is not queued is counted in ``SCHED_STATUS[23:16]``. Neither
raises an interrupt, and the inbound stream is never held.

7. Completion queue
===================

The completion queue holds 32 entries of head fields, type, tag, cluster
and tail data. ``CQ_POP`` removes the oldest. The reservation total and the
queue count together never exceed 32.

A matched answer moves one entry from reserved to queued in the cycle in
which it is queued. The entries given back by a final answer or a SCAN
credit are subtracted from the reservation total one cycle later. For that
cycle the free count is smaller than it could be, which is safe.

8. Fencing
==========

Fencing is not in this release. ``fence_o`` is zero, ``CL_STATUS[1]`` reads
0 and ``PROGRESS_TIMEOUT`` is held for the timers. The state machine will
implement the following rules.

* A cluster is fenced when its ``pwr_ok_i`` falls or one of its progress
  timers reaches ``PROGRESS_TIMEOUT``.
* Each unit of a cluster has its own progress timer. The timer of a unit
  runs while that unit holds a command that is not answered or, for the scan
  host, a SCAN packet that is not credited.
* A timer restarts only on its own unit's answers, credits and heartbeats.
  Traffic of another unit never restarts it.
* The scan timer does not run while all SCAN credits of the cluster are
  home.
* A fenced cluster offers no candidate, and its ``fence_o`` bit is high
  until the host releases it.

9. Assertions
=============

The concurrent assertions of the unit are listed below. They are written
with the project's assertion macros and run in every simulation.

=============================  ====================================================================
Module                         Properties
=============================  ====================================================================
``hw_sched``                   Only eligible packets chosen, chosen packet fits, one cluster
                               matches an answer, fence low, queue level on interrupt bit 0
``hw_sched_regs``              One register selected, writes by the owner, one commit at a time,
                               answer known
``hw_sched_host``              Chosen only when offered, sent only when chosen, one pending
                               packet, pending length and VNET legal, no write after the lock left
``hw_sched_cluster``           Credits within 0 to 4, spent only when held, SCAN credits plus
                               uncredited packets equal 4, one command per unit, entries left at
                               most 9 and zero when idle, credits close only uncredited packets
``hw_sched_stream``            Handshake on every VNET, whole packets, heads open and tails close
                               packets, only CTRL and SCAN used
``hw_sched_sink``              Handshake on CTRL, no traffic on other VNETs, heads and tails in
                               order, ready held high
``hw_sched_cq``                Reservation at most 32, queued plus reserved at most 32, free count
                               consistent, a matched answer always has room, a reservation fits
=============================  ====================================================================

10. Verification status
=======================

The unit was linted with Verilator (``-Wall``) and slang, and checked by the
synthesis lint for latches, loops and undriven or multiply driven nets, for
the small and the large build. Synthesized alone at the slow ASAP7 corner,
the large build met the 2.78 ns clock with about 0.4 ns to spare. Its
longest path runs from a pending packet through the eligibility check, the
cluster arbiter and the reservation sum into the free count register.

A unit smoke test ran in both simulators with random NI backpressure and
from a random initial state. It injects a register read, a MBIST run, a
three-flit SCAN packet and a register write that waits for its unit,
answers them, and checks the injected flits, the credits, the reservations,
the completion queue, four kinds of refused commit, an answer without a
reservation, a pending packet that stays across a lock change and the
staging clear when the lock leaves a host. The smoke test is not in the
project's test list, and no top-level test has run through the unit.
