==========================
hw_ni Network Interface
==========================

1. Design
=========

hw_ni connects one endpoint to its router. In a cluster tile it reassembles
inbound packets, hands CTRL commands to the tile's units, performs cluster
register accesses, packetizes the units' messages and returns end-to-end
credits to the controller. At the hub the same module, built with
``HubMode = 1``, serves the controller and the allocator and passes whole
packets of every virtual network between the router and its client streams.

The module is built from the submodules listed below.

=====================  ==========================================================
Module                 Function
=====================  ==========================================================
``hw_ni_inbound``      Eight VC buffers, head order per virtual network, drain
                       arbiter, credit return and inbound queues
``hw_ni_outbound``     Outbound queues, whole-packet count, VC selection,
                       credit counters, SCAN priority in hub mode and link
                       output flop
``hw_ni_scan_buf``     The two SCAN packet buffers of hub mode, their open
                       order and the choice between two open packets
``hw_ni_sink``         Delivers or sinks whole SCAN packets under fence
``hw_ni_dispatch``     Decodes CTRL commands and hands them to the units or to
                       the register unit
``hw_ni_regs``         Register access pipeline, NI registers and answer queue
``hw_ni_msg``          Arbiter over unit messages, answers and credits, and the
                       packetizer
``hw_ni_pkg``          Internal types and queue depths
=====================  ==========================================================

Only ``hw_ni_inbound``, ``hw_ni_outbound`` and ``hw_ni_scan_buf`` are used
in hub mode. Every queue is built from flops with ``hw_fifo``, and the SCAN
packet buffers are flop arrays.

2. Parameters
=============

The parameters of hw_ni are listed below.

===========  ====================  ==========================================
Parameter    Default               Meaning
===========  ====================  ==========================================
``HubMode``  0                     1 for the controller and allocator NIs
``EpPort``   ``EP_CLUSTER``        Source port written into outgoing heads
                                   (``EP_CTRL`` or ``EP_ALLOC`` in hub mode)
===========  ====================  ==========================================

3. Ports
========

All ports are synchronous to ``clk_i``. Client streams are indexed by
``vnet_e`` and unit ports by ``unit_e``. The ports are listed below.

====================  ===  =============================  =====================================================
Port                  Dir  Type                           Description
====================  ===  =============================  =====================================================
``clk_i``             in   logic                          Fabric clock
``rst_ni``            in   logic                          Asynchronous reset, active low
``x_i``, ``y_i``      in   logic [1:0]                    Router coordinates
``cluster_i``         in   logic [3:0]                    Cluster number, read in ``NI_ID``
``link_la_i``         in   ``link_la_t``                  Lookaheads from the router, ignored
``link_in_i``         in   ``link_flit_t``                Flits from the router
``link_credit_o``     out  ``link_credit_t``              Credits to the router, from a flop
``link_la_o``         out  ``link_la_t``                  Lookaheads to the router, from a flop
``link_out_o``        out  ``link_flit_t``                Flits to the router, from a flop
``link_credit_i``     in   ``link_credit_t``              Credits from the router
``rx_valid_o[v]``     out  logic [3:0]                    Inbound stream valid
``rx_ready_i[v]``     in   logic [3:0]                    Inbound stream ready
``rx_flit_o[v]``      out  ``pkt_flit_t`` [3:0]           Inbound flits, whole packets in head order
``tx_valid_i[v]``     in   logic [3:0]                    Outbound stream valid
``tx_ready_o[v]``     out  logic [3:0]                    Outbound stream ready
``tx_flit_i[v]``      in   ``pkt_flit_t`` [3:0]           Outbound flits, head payload formed by the client
``cmd_valid_o[u]``    out  logic [3:0]                    Command for unit ``u``, one-hot
``cmd_ready_i[u]``    in   logic [3:0]                    Unit command buffer free
``cmd_o``             out  ``cmd_t``                      Command, shared by all units
``msg_valid_i[u]``    in   logic [3:0]                    Message from unit ``u``
``msg_ready_o[u]``    out  logic [3:0]                    Message taken
``msg_i[u]``          in   ``msg_t`` [3:0]                Message, one flit or two with ``has_data``
``scan_release_i``    in   logic                          Scan host finished one SCAN packet whose
                                                          credit no ``SCAN_RESULT`` carries
``reg_req_o``         out  ``reg_req_t``                  Cluster register access, from flops
``reg_rsp_i[u]``      in   ``reg_rsp_t`` [3:0]            Unit answer, the cycle after the access
``fence_i``           in   logic                          Fence from the scheduler
``pwr_ok_i``          in   logic                          Synchronized cluster power good
``abort_o``           out  logic                          Abort to the scan host and MBIST
====================  ===  =============================  =====================================================

In cluster mode the streams that are not used are tied off. ``rx_valid_o``
is zero for CTRL and REQ, and ``tx_ready_o`` is zero for CTRL, SCAN and RSP.
Unit index ``UNIT_REGS`` is the NI itself, so ``cmd_valid_o[UNIT_REGS]``,
``cmd_valid_o[UNIT_SCAN]`` and ``msg_ready_o[UNIT_REGS]`` stay zero and
``msg_i[UNIT_REGS]`` and ``reg_rsp_i[UNIT_REGS]`` are ignored. In hub mode
every unit, register and fence port is ignored or driven to zero.

4. Inbound path
===============

4.1 VC buffers and credits
--------------------------

Each of the 8 VCs (``{vnet, vc}``) has a 4-flit buffer. The NI is the
router's downstream, so the router spends a credit for each flit it sends.
One flit a cycle leaves the buffers, chosen by a round-robin arbiter over
the virtual networks that have a flit ready and room in their queue. The
credit flop is set in the cycle the flit leaves its buffer, and the credit
is on ``link_credit_o`` in the next cycle. Nothing on ``link_in_i`` reaches
``link_out_o`` or ``link_credit_o`` in the same cycle.

4.2 Order
---------

A two-entry order queue per virtual network records the VC of each head in
the order of arrival. Only the VC at the front of this queue may drain, and
the entry leaves when that packet's tail drains. Packets of one virtual
network are therefore delivered in the order their heads arrived, and the
flits of an older packet all leave before the next packet starts, even when
the next packet is complete in the other VC. Two entries suffice because
the router gives a VC to a new packet only after every credit of the
previous one is back, so a VC buffer holds at most one packet.

4.3 Inbound queues
------------------

Drained flits enter a queue per virtual network. Its head feeds the client
stream, the command dispatch or the SCAN sink. The queue depths are given
below.

==========  ======================  =================  ===================================
VNET        Cluster mode            Hub mode           Consumer in cluster mode
==========  ======================  =================  ===================================
CTRL        8 flits (4 packets)     2 flits            Command dispatch
SCAN        36 flits (4 packets)    2 flits            ``rx[SCAN]`` through the SCAN sink
REQ         none, flits dropped     2 flits            Not used
RSP         2 flits                 2 flits            ``rx[RSP]`` (LRC)
==========  ======================  =================  ===================================

The CTRL and SCAN queues hold every packet that the controller may send
under its end-to-end credits, so the drain never waits on them while the
controller keeps to its credits. In hub mode the clients consume at link
rate and two flits keep the stream at one flit a cycle. The one exception is
the scheduler, which takes no CTRL flit in the cycle after a ``SCAN_RESULT``
that carries a credit (Scheduler, section 8.1). The CTRL queue then holds
the next flit.

5. Outbound path
================

5.1 Queues
----------

Each virtual network has one outbound queue, except SCAN in hub mode, which
has two packet buffers (section 5.3). Injection is store and forward. A
packet is injected only once its tail is in the queue, counted by a
per-queue count of tails, so a client that stops in mid-packet never leaves
a partial packet holding a router VC. Packets of one virtual network are
injected in queue order. The flits of a packet are sent in order on its VC,
and flits of different virtual networks may interleave on the link.

The queue depths are given below. A packet longer than its queue can never
be injected, and an assertion reports it.

==========  ======================  ==============================
VNET        Cluster mode            Hub mode
==========  ======================  ==============================
CTRL        4 flits                 4 flits
SCAN        none                    2 packet buffers of 9 flits
REQ         2 flits                 2 flits
RSP         none                    4 flits
==========  ======================  ==============================

5.2 VCs and link
----------------

One ``hw_credit_cnt`` per router input VC starts at 4. A new packet takes a
VC of its virtual network only when that VC is free, which means the
previous packet's tail has been sent and all 4 credits are back. VC 0 is
taken when both are free. A credit can be spent in the cycle it arrives on
``link_credit_i``, also as the fourth credit that frees a VC. A round-robin
arbiter chooses one flit a cycle among the virtual networks that are in
mid-packet with a credit, or hold a whole packet with a free VC. The chosen
flit's lookahead is registered into ``link_la_o`` in that cycle, and the flit
follows one cycle later on ``link_out_o`` with its flit type, virtual network
and VC. The ``err`` and ``spare`` bits are zero. The lookahead's port is the
XY route of the packet at the NI's own router (``x_i``, ``y_i``), computed
from the head's destination and kept for the packet's body and tail, and the
head's ``la_port`` field is set to it. The router can then bypass the head
at the first hop.

5.3 Two open SCAN packets in hub mode
-------------------------------------

In hub mode up to two SCAN packets are open at once, one on each SCAN VC,
so a packet that waits for credits at the first hop does not hold back the
next one, which the controller launches in its next slot (Scheduler,
section 6.3). The SCAN packets are held in two packet buffers of 9 flits,
written in turn. ``tx_ready_o[SCAN]`` is high for a head only while the
buffer in turn is empty, and stays high from the head to the tail, so a
packet is never stalled once its head is taken. A buffer is empty again in
the cycle after its tail is granted the link. The allocator NI sends no
SCAN packets and leaves its buffers unused.

A buffered packet opens when its tail is in, a SCAN VC is free, and the
other buffer holds no older packet that is not yet open. The older packet
therefore always sends its head first, and SCAN heads leave in the order in
which they were handed over. A packet takes VC 0 when both are free and the
free one otherwise. Because a VC is free only once the packet before it has
sent its tail and got back all its credits, the two open packets are
always on different VCs.

Each buffer reads its packet through an index that is zero until the head
is granted, counts the flits sent and returns to zero after the tail.
Because a packet has at most 9 flits, the index never passes the last
entry. Its 4 bits could name entries 9 to 15, and those values, which never
occur, read the last entry so that simulation and netlist agree.

In hub mode SCAN has priority on the link. The other virtual networks take
part in the round robin of section 5.2 only in cycles in which no SCAN flit
can be granted, so CTRL traffic never delays a SCAN flit (Scheduler,
section 6.5). When SCAN is granted, the flit is taken from the older open
packet if that has a credit, and otherwise from the younger open packet or
the packet being opened. The choice is made in the grant cycle from the
credit counters, a credit arriving in that cycle included, so a packet
without a credit never takes the cycle from one that has one. The flits of
the two packets may interleave on the link.

Two open packets may be for the same cluster, and they are delivered in the
order in which they were handed over. Three rules that hold without this
change keep the order.

* The NI sends the older packet's head first, as above, and its lookahead
  reaches the router's input first.
* In every router, a head is offered to switch allocation only after the
  older head of its virtual network at the same input, if bound for the
  same output, has won the switch (Router, section 7, and Interface
  Specification, section 5.4). Both packets follow the same XY route, so
  they meet this rule at every router and the older head's lookahead
  reaches each next router first.
* The cluster NI delivers the packets of one virtual network in the order
  in which their heads arrived (section 4.2).

The router's input VC choice stays round robin. The NI in hub mode is never
fenced. Every packet in its buffers is sent whole, also when the scheduler
fences its cluster or the cluster's power falls while the packet is open,
and the cluster NI sinks a fenced packet to its tail (section 9.2).

6. Cluster commands
===================

6.1 Dispatch
------------

The dispatch takes CTRL packets from the head of the inbound CTRL queue. A
packet is complete when its tail is at the queue head. Its decision is made
in that cycle and is final. The command is handed on as listed below.

==================  ==============================  ============================
Type and length     Handed to                       Final answer
==================  ==============================  ============================
``REG_WR``, 2       Register unit                   ``COMPL`` OK or ERROR
``REG_RD``, 1       Register unit                   ``RD_DATA`` or ``COMPL`` ERROR
``MBIST_RUN``, 1    ``cmd_valid_o[UNIT_MBIST]``     From the MBIST
``LRC_CMD``, 1      ``cmd_valid_o[UNIT_LRC]``       From the LRC
Other               Register unit                   ``COMPL`` ERROR, unit REGS
==================  ==============================  ============================

A packet whose type is not one of the four commands, or whose flit count is
not that of its type (two for ``REG_WR``, one for the others), is malformed.
This covers every CTRL packet longer than 2 flits. A malformed packet is
sunk to its tail, answered by a ``COMPL`` with status ERROR and unit REGS,
and counted in ``NI_UNKNOWN``.

A unit command is held in an output register until the unit takes it, with
``cmd_valid_o`` one-hot and ``cmd_o`` stable. A new command can be loaded in
the cycle the previous one is taken.

6.2 Register unit
-----------------

The register unit is a three-stage pipeline that takes one command a cycle.
In the first cycle after the dispatch hands it a command, ``reg_req_o``
carries the access with ``valid`` high for that cycle only. Each unit
decodes ``addr[11:8]`` against its own number. In the next cycle the NI
takes ``reg_rsp_i[addr[11:8]]``, or its own register for unit 0, and writes
the answer into a 4-entry answer queue. A command is accepted only while
the answer queue has room for every command already in the pipeline. An
address whose unit field is 4 or more is answered with ERROR. The
``host`` field of ``reg_req_o`` is ``HOST_NONE``.

The NI registers (unit 0) are listed below. Any other address in unit 0 is
unmapped, and a write to a read-only register is refused. Both are answered
with ERROR and change nothing.

=========  ===============  ====  ==============================================
Address    Name             Type  Contents
=========  ===============  ====  ==============================================
0x000      ``NI_ID``        RO    [3:0] ``cluster_i``, [7:4] ``x_i``, [11:8] ``y_i``
0x004      ``NI_STATUS``    RO    [0] ``pwr_ok_i``, [1] ``fence_i``, [2] ``abort_o``
0x008      ``NI_UNKNOWN``   RO    [15:0] malformed CTRL packets, saturating at
                                  65,535, [31:16] zero
0x00C      ``NI_SCRATCH``   RW    Scratch, reset to zero
=========  ===============  ====  ==============================================

``NI_UNKNOWN`` counts one cycle after the dispatch takes the packet, so a
read that follows the malformed packet sees it. Because every command is
fenced, a read of ``NI_STATUS`` over the network sees bits [2:1] low.

7. Unit messages
================

The message arbiter is a round-robin arbiter over five sources: the answer
queue of the register unit, the messages of the scan host, MBIST and LRC,
and pending credits. The winner is loaded into a one-message packetizer
stage when the stage is empty or sends its last flit in that cycle, and
``msg_ready_o`` is high for the winner in that cycle. The stage writes the
head and, for a message with ``has_data``, a tail carrying ``data`` into the
outbound CTRL queue, one flit a cycle.

The head is formed as follows: ``dst`` is ``(0,0,EP_CTRL)``, ``src`` is
``(x_i, y_i, EpPort)``, ``len`` is 1 or 2, ``la_port`` is zero, and
``mtype``, ``tag`` and ``fields`` are taken from the message.

8. End-to-end credits
=====================

A CTRL credit becomes due when a command is taken by its unit
(``cmd_valid_o[u]`` and ``cmd_ready_i[u]``) or by the register unit, which
includes malformed and fenced commands. A SCAN credit becomes due on each
cycle with ``scan_release_i`` high, and when the SCAN sink drops the tail of
a fenced packet. Up to two credits of each kind can become due in one cycle.
The scan host carries the credit of a packet whose last slice ends a window
in that window's ``SCAN_RESULT`` (Interface Specification, section 7). That
credit passes through the NI inside the message and is not counted here.

Due credits are counted in two 4-bit counters. While either is non-zero the
credit source requests the message arbiter. When it wins, one ``CREDIT``
message with tag zero carries both counts in ``credit_fields_t`` and the
counters restart from the credits due in that cycle. A message that a unit
handed over before a credit became due is already in the packetizer stage
or the CTRL queue, so the ``CREDIT`` is sent behind it. A counter that would
pass 15 saturates, which the controller's credit limits make impossible, and
an assertion reports it.

The zero-load latencies are given below in cycles from the cycle a flit is
on ``link_in_i``.

=============================================  =======
Event                                          Cycles
=============================================  =======
Credit for the flit on ``link_credit_o``       2
Single-flit packet valid on a client stream    2
``reg_req_o`` valid for a ``REG_RD``           3
``CREDIT`` for that ``REG_RD`` on the link     6
``RD_DATA`` for that ``REG_RD`` on the link    8
=============================================  =======

9. Fencing
==========

The cluster is fenced while ``fence_i`` is high or ``pwr_ok_i`` is low.
``abort_o`` follows that condition in the same cycle, so the scan host and
the MBIST end any run. REQ and RSP are never fenced, and the LRC keeps its
RSP stream and its REQ injection throughout.

While fenced, the NI sinks every CTRL and SCAN packet that reaches it and
returns every credit for them. Inbound VC buffers drain into the queues as
usual, so each flit frees its buffer entry and its link credit is returned
whether the packet is delivered or sunk. The outcome for each kind of packet
is given below.

=======================================  ==============================================
Packet                                   Outcome
=======================================  ==============================================
CTRL command decided while fenced        ``COMPL`` from the register unit, FENCED or
                                         ABORTED, CTRL credit at the decision
CTRL packet whose head was taken before  Sunk to its tail and answered as above, even
or during the fence                      when the fence ends before the tail arrives
SCAN head at the queue front while       Sunk to its tail, SCAN credit when the tail is
fenced, not yet offered                  dropped
SCAN head offered on ``rx[SCAN]``        Delivered whole to the scan host, which
before the fence                         consumes it under ``abort_o`` and reports it
                                         processed
Command held in the output register      Handed to its unit, which answers it (the
when the fence starts                    MBIST ends ABORTED)
=======================================  ==============================================

9.1 CTRL commands
-----------------

The dispatch decides at the tail. A command is fenced when the fence is high
in the cycle of its decision, or was high in any cycle since its head was
taken. The second case keeps a two-flit ``REG_WR`` whose head arrived before
a short fence from being executed when its tail arrives after the fence.

A fenced command is answered by a ``COMPL`` with status FENCED, or ABORTED
when ``fence_i`` is low and only power is low. When the fence has already
ended at the decision, the status of its last cycle is used. The ``unit``
field is the unit the command was for (REGS for malformed packets), so the
controller can release that unit's outstanding command. An ``LRC_CMD`` is
fenced like any other command. No register access is made and no unit
command is issued. The CTRL credit is returned as for any other command, in
the cycle the register unit takes the command.

9.2 SCAN packets
----------------

The SCAN sink decides at each head. A head that reaches the front of the
SCAN queue while fenced is sunk with the rest of its packet, including body
flits that arrive after the fence ends, and the NI returns its credit when
the tail is dropped. Packets already in the queue when the fence starts are
sunk in turn as their heads reach the front. A packet whose head was offered
to the scan host before the fence is delivered whole and credited by the
scan host, in its last ``SCAN_RESULT`` or by ``scan_release_i``. Packets are
never cut, and a head offered on ``rx[SCAN]`` is never withdrawn.

9.3 Units under abort
---------------------

The scan host and the MBIST must keep taking the SCAN stream and their
commands while ``abort_o`` is high, so that every packet inside the NI
leaves it and every credit returns. The controller therefore sees all 4 CTRL
and all 4 SCAN credits home once the last packet it sent has reached the NI
and been processed. A command already held in the output register when the
fence starts is still handed to its unit, which ends it under ``abort_o``.

10. Reset
=========

``rst_ni`` clears every queue, counter and credit counter (to 4 credits
each), the scratch register and the unknown count. ``tx_ready_o`` and
``msg_ready_o`` stay low while reset is asserted and in the first cycle
after it is released. ``rx_valid_o``, ``cmd_valid_o``, ``reg_req_o.valid``,
``link_la_o.valid``, ``link_out_o.valid`` and ``link_credit_o.valid`` are low
in reset, and the lookahead ports kept per VC return to LOCAL.

11. Assertions
==============

Every module carries concurrent assertions through the project's macros.
They check the handshake rule on every ``rx``, ``tx``, ``cmd`` and ``msg``
stream and on internal streams, the absence of overflow in every VC buffer,
order queue and answer queue, packet framing on each inbound VC (no
interleaving) and on each outbound queue, whole-packet injection, injection
only with a credit and a head only on a free VC, a one-hot ``cmd_valid_o``,
and credit counters within range. In hub mode they also check that at most
two SCAN packets are open and on different VCs, that SCAN heads leave in
the order in which they were written, that a SCAN head is taken only into
an empty buffer, that ``tx_ready_o[SCAN]`` stays high from a head to its
tail, that each buffer's read index stays below the length of the packet
written, that the older open packet is served first when it has a credit,
and that SCAN wins the link whenever a SCAN flit can go.

The fence has assertions of its own, listed below.

===========================  ===================================================
Assertion                    Property
===========================  ===================================================
``NiAbortWhileFenced_A``     ``abort_o`` is high exactly while ``fence_i`` is
                             high or ``pwr_ok_i`` is low
``DispatchFencedNoCmd_A``    No command is loaded for a unit while fenced
``DispatchFencedReject_A``   A command decided while fenced goes to the
                             register unit as a reject
``DispatchFencedStatus_A``   Its answer carries the status of the fence
``DispatchFenceHeld_A``      A fence seen in mid-packet is held only while a
                             packet is open
``SinkFreshHead_A``          A head that reaches the sink while fenced and was
                             not offered before is never offered
``SinkWholeSunk_A``          Every flit of a sunk packet, up to its tail, is
                             sunk and never offered
``SinkWholeDelivered_A``     A packet whose head was delivered is never cut
``SinkCreditAtTail_A``       The credit of a sunk packet is returned at its
                             tail only
===========================  ===================================================
