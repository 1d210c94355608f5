=====================
hw_rtr Router
=====================

1. Design
=========

hw_rtr is the five-port virtual-channel router of the mesh. Every tile uses
the same module, and the router's coordinates arrive on ``x_i`` and ``y_i``,
which are tied at the instance. Each input port holds 8 VCs (4 virtual
networks of 2 VCs) with a 4-flit buffer each. Routing is XY, flow control uses
credits per downstream VC, and switch allocation is separable and input
first.

The router follows the optimized pipeline of On-Chip Networks (router
pipeline, Pipeline Optimizations). Every flit is announced by a lookahead one
cycle ahead of it on the link. The lookahead names the flit's output port at
this router (lookahead routing), so route computation is not a pipeline
stage. The lookahead takes part in switch allocation while its flit crosses
the link, and a winning flit goes from the link register straight to switch
traversal (lookahead bypass). A head that wins the switch takes the first VC
of a free-VC queue kept per output and virtual network (VC selection), so
there is no VC allocator, and heads request the switch before they hold a VC
(speculative switch allocation). A flit whose lookahead loses is buffered and
takes buffer write, switch allocation, switch traversal and link traversal.
At zero load a bypassed flit spends 2 cycles per hop and a buffered one 4.
Link, lookahead and credit outputs are driven from flops.

The router is built from the modules listed below.

===================  ==========================================================
Module               Contents
===================  ==========================================================
hw_rtr               Wiring of five input units and five output units, and the
                     ownership assertions
hw_rtr_input         Lookahead and link registers, 8 VC buffers (hw_fifo), VC
                     state, route and age registers, input stage of switch
                     allocation, bypass rule, switch register, credit flop
hw_rtr_route         XY route of one head at a given router
hw_rtr_output        Output arbiter, free-VC queues, credit counters
                     (hw_credit_cnt), downstream VC state, next-hop route,
                     lookahead register, crossbar select and link register
===================  ==========================================================

2. Ports and parameters
=======================

The ports of hw_rtr are given below. Arrays of ports are indexed by
``port_e``: LOCAL (0), NORTH (1, towards y + 1), EAST (2, towards x + 1),
SOUTH (3) and WEST (4).

================  ====  =================================  ===========================================
Port              Dir   Type                               Description
================  ====  =================================  ===========================================
``clk_i``         in    logic                              Fabric clock
``rst_ni``        in    logic                              Asynchronous reset, active low
``x_i``           in    logic [CoordWidth-1:0]             X coordinate of this router
``y_i``           in    logic [CoordWidth-1:0]             Y coordinate of this router
``in_la_i``       in    ``link_la_t`` [NumPorts-1:0]       Lookaheads arriving on each input
``in_flit_i``     in    ``link_flit_t`` [NumPorts-1:0]     Flits arriving on each input
``in_credit_o``   out   ``link_credit_t`` [NumPorts-1:0]   Credits returned upstream on each input
``out_la_o``      out   ``link_la_t`` [NumPorts-1:0]       Lookaheads leaving on each output
``out_flit_o``    out   ``link_flit_t`` [NumPorts-1:0]     Flits leaving on each output
``out_credit_i``  in    ``link_credit_t`` [NumPorts-1:0]   Credits arriving from downstream
================  ====  =================================  ===========================================

The parameters are listed below. Both default to the package sizes, which the
mesh uses. Smaller values exist only for the formal proofs.

==========  ===================  ======================================================
Parameter   Default              Meaning
==========  ===================  ======================================================
``Vnets``   ``NumVnets`` (4)     Virtual networks served, VC index ``{vnet, vc}``
``Depth``   ``VcDepth`` (4)      Flits per VC buffer, and credits per downstream VC
==========  ===================  ======================================================

An unconnected input has lookahead ``valid``, flit ``valid`` and credit
``valid`` tied low. While ``rst_ni`` is low every lookahead, flit and credit
output is low and link inputs are ignored.

3. Pipeline
===========

3.1 Stages
----------

The stages below count from the cycle in which a flit is valid on
``in_flit_i`` (cycle 0). Its lookahead was valid on ``in_la_i`` in cycle -1
and sits in the lookahead register in cycle 0. The bypass path is taken when
the lookahead wins switch allocation in cycle 0.

=====  ===========================  ==============================================================
Cycle  Bypass path                  Buffered path
=====  ===========================  ==============================================================
-1     Lookahead on ``in_la_i``     Lookahead on ``in_la_i``
0      Lookahead switch             Lookahead loses or is not eligible (section 6.3). The VC
       allocation. Winner takes     counts as occupied from now on. Flit captured in the link
       its VC, the credit flop is   register
       set, the next-hop route is
       computed. Flit captured in
       the link register
1      Switch traversal from the    Buffer write. The input stage picks the VC that requests
       link register. Lookahead     the switch in cycle 2
       on ``out_la_o``
2      Flit on ``out_flit_o``       Switch allocation. Winner takes its VC, the credit flop is
                                    set, the next-hop route is computed, the flit is read into
                                    the switch register
3                                   Switch traversal. Lookahead on ``out_la_o``
4                                   Flit on ``out_flit_o``
=====  ===========================  ==============================================================

The flit leaves in cycle 2 on the bypass path and in cycle 4 on the buffered
path. Since the flit on ``out_flit_o`` in cycle 2 is in cycle 0 at the next
router, a flit that is bypassed at every router spends 2 cycles per hop, and
one that is buffered at every router 4. A buffered flit that loses switch
allocation tries again in a later cycle (section 6.2).

3.2 Lookahead
-------------

A lookahead (``link_la_t``) carries the flit type, virtual network and VC of
its flit and the flit's output port at the receiving router. It is driven
from a flop and is valid on the link exactly one cycle before its flit, and
every flit has one. For a head the port is the route computed by the sender
(section 4). For a body or tail it is the port of its head, which the sender
keeps per downstream VC. The sender also writes the port into the head's
``la_port`` field, so a buffered head carries the same value.

A router sends port LOCAL on a link whose receiver is an endpoint: its LOCAL
output, and at (0,0) the WEST output (controller) and the SOUTH output
(allocator). Endpoints ignore the lookahead they receive.

4. Routing
==========

A router computes the route of a head at the next router, in the cycle in
which the head wins switch allocation, and sends it in the lookahead. It uses
the destination endpoint in the top bits of the head payload
(``head_t.dst``), taken from the link wires on the bypass path and from the
buffer on the buffered path, and the coordinates of the neighbour behind the
winning output: (x + 1, y) for EAST, (x - 1, y) for WEST, (x, y + 1) for
NORTH and (x, y - 1) for SOUTH. The route at a router (x, y) is chosen in the
order given below.

=====================================================  ==============
Condition                                              Output
=====================================================  ==============
``dst.x > x``                                          EAST
``dst.x < x``                                          WEST
``dst.x == x`` and ``dst.y > y``                       NORTH
``dst.x == x`` and ``dst.y < y``                       SOUTH
Same router, port ``EP_CLUSTER``                       LOCAL
Same router, port ``EP_CTRL``                          WEST
Same router, port ``EP_ALLOC``                         SOUTH
Same router, port ``EP_NONE``                          LOCAL
=====================================================  ==============

The first router of a packet gets its route from the injecting NI, which
computes it with its own router's coordinates (NI document, section 5).
Body and tail flits follow their head. ``EP_CTRL`` and ``EP_ALLOC`` exist
only at router (0,0). An assertion fires when a head names them at any other
router, because such a packet would return to the router it came from.

5. Flow control and VC selection
================================

5.1 Credits and VC ownership
----------------------------

Each output keeps one credit counter per downstream VC (``hw_credit_cnt``),
reset to 4. A flit spends a credit at its switch grant, on either path. The
receiving router sets its credit flop in the cycle in which it grants that
flit the switch: at the lookahead's grant for a bypassed flit, and at the
buffered flit's own grant otherwise. The credit is on ``in_credit_o`` in the
next cycle and is added to the upstream counter at the end of the cycle in
which it arrives. The input stage of switch allocation (section 6.1) counts
an arriving credit in that cycle, so a flit that it frees requests the
switch in the next cycle.

Each downstream VC is in one of three states. It is free while it waits in
its free-VC queue, held from the grant of the head that takes it until the
grant of its tail, and draining from then until all 4 credits are back. It
returns to the tail of its queue in the cycle in which its last credit
arrives, and can be taken by a head from the next cycle. A head-tail packet
takes and releases its VC at the same grant. Packets therefore never share a
VC buffer, and the flits of two packets never interleave within a VC.

5.2 Free-VC queues
------------------

Each output keeps one free-VC queue per virtual network, holding the free
downstream VCs of that network in the order in which they became free. After
reset the queue holds VC 0 and then VC 1. The queue's entries and its
non-empty flag are registers. A head that wins the output takes the VC at
the head of its network's queue, which is popped in that cycle. When both VCs
of a network return in one cycle, VC 0 is placed first. A VC in the queue
has all 4 credits, so a head never wins without a credit.

5.3 Credit loops
----------------

The credit loop of a bypassed flit is given below, counted from the upstream
switch grant that spends the credit (cycle 0). It is the loop of two routers
on a mesh link at zero load.

=====  ==========  ====================================================================
Cycle  Router      Action
=====  ==========  ====================================================================
0      Upstream    Switch grant. Credit counter decremented, lookahead register loaded
1      Upstream    Switch traversal. Lookahead on the link
2      Downstream  Lookahead wins switch allocation and sets the credit flop. Flit on
                   the link
3      Link        Credit on ``in_credit_o``, added to the upstream counter
4      Upstream    Switch grant of the flit that spends the returned credit
=====  ==========  ====================================================================

The loop is 4 cycles and covers the 4-flit buffer, so one VC streams at the
full link rate while its flits are bypassed. When the downstream flit is
buffered its credit is set at its own grant in cycle 4 (section 3.1), on the
wire in cycle 5, and spent upstream in cycle 6. One VC of buffered flits
therefore streams at most 4 flits in 6 cycles, and the two VCs of a virtual
network together can fill the link.

A downstream VC is reused one cycle after its last credit arrives. On the
bypass path the tail's credit arrives in cycle 3 after the tail's grant, the
VC is in its queue in cycle 4, and a head can win with it in cycle 4.

An endpoint's link is shorter. An NI that grants a flit in cycle 0 drives
its lookahead in cycle 1 and the flit in cycle 2, and spends a credit that
arrives in the same cycle. A router sends the lookahead to an NI like any
other, and the NI returns a credit in the cycle after a flit arrives.

6. Switch allocation
====================

6.1 Input stage
---------------

Each input's round-robin arbiter over its 8 VCs runs one cycle before switch
allocation, in the buffer-write cycle, from registered state and the
arriving credits. Its choice is registered and becomes the input's buffered
request in the next cycle. A VC is offered when one of the following holds.

* It holds a downstream VC, and both a flit and a credit remain after the
  request that is already pending. A flit in buffer write counts.
* Its head is buffered or in buffer write, no older head of its virtual
  network at this input waits for the same output (section 7), and the
  free-VC queue of its network at its output is not empty or gets a VC back
  in this cycle.

A pending request is assumed to win, so its flit and credit are not offered
twice, and the flit behind a pending head is offered on the VC that the head
will take. A buffered request that meets the output arbiter and loses stays in
the request register for the next cycle, and the input stage's choice of that
cycle is dropped. A waiting flit therefore requests in every cycle. A request
that is masked before arbitration (section 6.2) is not kept.

6.2 Output arbitration
----------------------

In the switch allocation cycle each input presents at most one request: its
buffered request if it has one, otherwise its lookahead if that is eligible
for bypass (section 6.3). Before arbitration a request is masked in two
cases only.

* A head, buffered or lookahead, is masked when the free-VC queue of its
  network at its output is empty (the queue's registered non-empty flag).
* A lookahead body or tail is masked when its downstream VC has no credit in
  the registered counter.

Every other request meets the rest in one round-robin arbiter over the 5
inputs at each output. Buffered and lookahead requests, heads and bodies have
equal rank, and a buffered request that loses is kept (section 6.1), so a
waiting buffered flit is granted within four grants of its output. Two lookaheads for one output in one cycle are
resolved by the same rotation. The loser's flit is buffered and requests
again from the input stage.

A winning head takes the head VC of its free-VC queue (section 5.2). A
winning body or tail uses the downstream VC of its packet. A buffered head
that was offered but finds its queue empty is masked, and its input's switch
slot is unused in that cycle. A buffered body always has a credit, because
the input stage checked it, and a head's VC has all of its credits, so a
winner never lacks a credit. An assertion checks this.

6.3 Lookahead bypass
--------------------

A lookahead of VC v at input i is eligible for bypass in cycle 0 only when
all of the following hold.

* Input i has no buffered request in cycle 0.
* VC v is not occupied: its buffer is empty, and the link register holds no
  flit of v whose lookahead lost.
* For a head, no head of the same virtual network at input i is buffered or
  in buffer write and bound for the same output.
* For a body or tail, VC v holds its downstream VC.

A lookahead that is not eligible, or is masked, or loses the output arbiter,
loses, and its flit is buffered. VC v counts as occupied from that cycle
until its buffer is empty, so every later flit of v is buffered behind it.

A bypassed flit leaves the link register in cycle 1, through the crossbar.
Because an input presents one request a cycle, the crossbar takes at most
one flit from each input, either its link register or its switch register.

7. Packet order
===============

Flits of one VC leave a router in the order in which they arrived. A flit
bypasses only when its VC is not occupied, and a flit that is buffered keeps
every later flit of its VC in the buffer behind it.

Heads of one virtual network at one input, bound for one output, take
downstream VCs in the order in which their lookaheads arrived. Each input
keeps one age bit per virtual network, naming the VC whose head arrived
first, which suffices because a VC buffer holds at most one packet. A head is
offered to switch allocation only when the older head of its network, if
bound for the same output, has won the switch. A lookahead head bypasses only
when no head of its network at its input waits for the same output. This
keeps the order of packets of one source, destination and virtual network on
every link, which the boot end marker and the scan slices rely on.

8. Reset
========

``rst_ni`` clears the lookahead and link registers, the bypass flags, VC
states, route and age registers, the inputs' request registers, credit flops,
credit counters (to 4), downstream VC states, the ports kept per downstream
VC, free-VC queues (to VC 0 then VC 1), the valid and select of the switch
stage and the arbiter pointers. VC buffer contents and the flits in the switch
registers are data and are not reset. The first lookahead may arrive in the first cycle after
reset ends.

9. Assertions
=============

The concurrent assertions below use the house assertion macros and are active
in simulation. The invariants of the proofs (section 10.2) are bound into
every router of the router testbench as well.

==========================  ================  ==============================================================
Assertion                   Module            Checks
==========================  ================  ==============================================================
``InFlitAfterLookahead_A``  hw_rtr_input      A flit arrives exactly one cycle after a lookahead
``InLookaheadMatches_A``    hw_rtr_input      The flit has the type, network and VC of its lookahead
``InLookaheadRoute_A``      hw_rtr_input      A head's lookahead port is its XY route at this router
``InBodyRouteKept_A``       hw_rtr_input      A body or tail lookahead names the port of its head
``InNoWriteWhenFull_A``     hw_rtr_input      No flit is written into a full VC buffer
``InHeadStartsPacket_A``    hw_rtr_input      A head arrives only on a VC with no open packet
``InBodyInPacket_A``        hw_rtr_input      A body or tail arrives only on a VC with an open packet
``InHeadIntoIdleVc_A``      hw_rtr_input      A head's lookahead finds its VC idle and not occupied
``InSaHasFlit_A``           hw_rtr_input      A buffered request always has a flit in its buffer
``InSaHolds_A``             hw_rtr_input      A buffered request comes from a VC that is not idle
``InBypassInOrder_A``       hw_rtr_input      A bypass grant goes only to a VC that is not occupied
``OutCreditOnSend_A``       hw_rtr_output     A flit is sent only with a credit
``OutHeadOnFree_A``         hw_rtr_output     A head wins only with a VC in its free-VC queue
``OutFreeVcFull_A``         hw_rtr_output     The VC a head takes has all its credits
``OutSendOnHeld_A``         hw_rtr_output     A body or tail is sent only on a held downstream VC
``OutQueueMatchesFree_A``   hw_rtr_output     Each free-VC queue holds exactly the free VCs, each once
``CreditNoUnderflow_A``     hw_credit_cnt     Counter never goes below 0
``CreditInRange_A``         hw_credit_cnt     Counter stays within 0 to 4
``RtrVcOneOwner_A``         hw_rtr            A downstream VC is held by at most one input VC
``RtrVcBusyOwned_A``        hw_rtr            A downstream VC is held exactly while it has an owner
``RtrCreditInRange_A``      hw_rtr            Every credit counter is within 0 to 4
``RouteHubEndpoint_A``      hw_rtr_route      Controller and allocator endpoints are named only at (0,0)
==========================  ================  ==============================================================

10. Formal proofs
=================

10.1 Properties
---------------

Two properties hold for every VC of every link direction, between two
routers and between a router and an NI.

* Credit conservation: the upstream credit count, plus the flits that have
  spent a credit and still hold it (upstream crossbar stage, link wires, and
  the downstream link register unless the flit was bypassed), plus the flits
  in the downstream buffer, plus a credit on the return wires, equals the
  buffer depth. A bypassed flit returns its credit at its lookahead's grant,
  so it no longer holds one when it reaches the link register.
* No interleaving: a head leaves the downstream link register, into the
  buffer or through the bypass, only when the last flit of its VC to leave
  it was a tail, or when none has left since reset.

The checker ``hw_rtr_link_check`` states both for one link direction. It
takes the upstream credit counters, up to three flight stages with the
lookahead beside each stage where the link has one, whether the flit in the
downstream link register still holds its credit, the downstream buffer
counts and the return credit, and follows the packet state of each VC from
the flits that leave the link register. On links into a router it also
follows the port of each packet, from the port of the last head the sender
sent on the VC, through the lookaheads in flight, to the receiver's route
register. Each property is written
twice, as a clocked assertion of one expression for the proof (under
``FORMAL``) and as a concurrent assertion for simulation.

10.2 Invariants
---------------

The properties are proved by k-induction, with the invariants below asserted
beside them so that they are inductive. The router's invariants sit in
checker modules bound into every instance, so they hold in each harness and
run as concurrent assertions in the router testbench.

=========================  =================  ==================================================
Module                     Bound into         Invariant
=========================  =================  ==================================================
``hw_fifo_lemmas``         hw_fifo            Write pointer equals read pointer plus count,
                                              modulo the depth, and the count is in range
``hw_rtr_input_lemmas``    hw_rtr_input       Buffer entries carry their VC's index. A head
                                              only in front of a VC whose head waits, a tail
                                              only last and with no flit of the VC in the link
                                              register. An idle VC empty, a waiting head in the
                                              buffer or in buffer write, packet state against
                                              the last entry or the VC state, the flit in the
                                              link register against the packet state and, when
                                              bypassed, against the VC state it set, a
                                              buffered request only with a flit and, for a
                                              body, a credit, routes in range
``hw_rtr_lemmas``          hw_rtr             One holder per downstream VC, held exactly while
                                              owned, every credit back while free, free-VC
                                              queues holding exactly the free VCs, the credit
                                              flag against its counter, the lookahead register
                                              against the flit in the crossbar, crossbar
                                              select in range
``hw_rtr_link_check``      none, instanced    Each flight stage framed against the packet state
                                              ahead of it, the packet state after the last stage
                                              equal to the upstream's sent state, a head in
                                              flight that holds a credit with nothing of its VC
                                              ahead of it, the checker's packet state equal to
                                              the downstream's, each lookahead equal to its
                                              flit's type and VC, each packet's port kept from
                                              sender to receiver
``hw_rtr_ni``              none, harness      The NI's busy VCs against the packet being sent,
                                              its outbound queues framed from the packet being
                                              sent to the one being written, whole packets
                                              counted by their tails, the message packetizer
                                              and the REQ writer against the queues
=========================  =================  ==================================================

10.3 Harnesses
--------------

The harnesses in ``formal/rtr`` are listed below. The abstract source
(``hw_rtr_fv_source``) keeps the link rules of the Interface Specification
(section 5.3): a flit is sent only with a credit, counting one that arrives in
the same cycle, and a packet starts only on a VC whose previous tail was sent
and whose credits are all back. It drives the lookahead in the cycle of its
choice and the flit from a flop one cycle later. Its flit type, VC, payload
and the port of each head are free, so heads are sent to every output, and
the body and tail keep their head's port. The abstract sink (``hw_rtr_fv_sink``)
frees an entry at any time and returns its credit from a flop. Every output
link of every harness has a sink or a router behind it, and every connected
link has a checker.

==================  ===================================================================
Harness             Set-up
==================  ===================================================================
``hw_rtr_single``   One router at (1,1). Sources on LOCAL and NORTH, sinks on every
                    output
``hw_rtr_pair``     Router A at (1,1) and router B at (2,1), joined by A's EAST output
                    and B's WEST input with their lookahead. Sources on A's LOCAL and
                    NORTH, sinks on A's other outputs and on every output of B
``hw_rtr_ni``       One router at (1,1) with 4 virtual networks, and hw_ni in cluster
                    mode on its LOCAL port, driving the router's local input and taking
                    its local output. A source on EAST, sinks on the other outputs. The
                    NI's client side is free, except that REQ packets are framed
==================  ===================================================================

The NI's own assertions are left out of the proofs (``HW_NO_ASSERT``). The NI
link is therefore proved for any behaviour of the cluster side other than
REQ framing, and for network traffic that ignores the end-to-end credits of
the Interface Specification.

Cover statements show that the proofs are not vacuous: a downstream VC of
the single router is reused and both of its VCs are open at once, a head is
bypassed at the single router while a flit of its other input is buffered, a
VC of the router-to-router link takes a second packet, a tail is bypassed at
router B, and the NI sends and receives a tail.

The testbench ``tb_rtr_harness`` (file list ``formal/rtr/harness.f``, test
``rtr_formal_harness``) drives all three harnesses with random stimulus for
20,000 cycles in the simulator, with every property and invariant as a
concurrent assertion. Its NI stimulus keeps the NI's client rules. The router
testbench instantiates ``hw_rtr_link_check`` on every router-to-router link of
the mesh and binds the router invariants into every router, so both
properties and the invariants are checked in every ``rtr_`` test.

10.4 Results
------------

The commands below are run from the repository root. ``make formal`` runs
every task of the three files but ``prove_full`` of the single router and
``prove`` of the NI harness, which ``make formal-full`` runs with a longer
limit. The results were measured with these commands on the RTL with the
lookahead pipeline.

.. list-table::
   :header-rows: 1
   :widths: 34 20 12 34

   * - Command and task
     - Size
     - Method
     - Result
   * - ``sby -f formal/rtr/rtr_single.sby``, task ``prove``
     - 2 VCs, 4-flit buffers
     - k-induction
     - Proved, 246 s
   * - same, task ``prove_small``
     - 2 VCs, 2-flit buffers
     - k-induction
     - Proved, 186 s
   * - same, task ``prove_full``
     - 8 VCs, 4-flit buffers
     - k-induction
     - Undecided: induction stopped at the 3,000 s limit
   * - same, task ``cover``
     - 2 VCs, 4-flit buffers
     - cover
     - Head bypassed beside a buffered flit at step 5, both VCs open at step 10, reuse at step 11, 233 s
   * - ``sby -f formal/rtr/rtr_pair.sby``, task ``prove``
     - 2 VCs, 4-flit buffers
     - k-induction
     - Proved, 1,034 s
   * - same, task ``cover``
     - 2 VCs, 4-flit buffers
     - cover
     - Tail bypassed at router B at step 7, second packet on a link VC at step 11, 1,117 s
   * - ``sby -f formal/rtr/rtr_ni.sby``, task ``prove``
     - 8 VCs, 4-flit buffers
     - k-induction
     - Undecided: base case of 4 steps passed, induction stopped at the 3,000 s limit
   * - same, task ``bmc``
     - 8 VCs, 4-flit buffers
     - bounded, 8 steps
     - No failure in steps 0 to 7. At depth 12 the ninth step alone ran for over 10 minutes
   * - same, task ``cover``
     - 8 VCs, 4-flit buffers
     - cover
     - NI receives a tail at step 6 and sends one at step 8, 852 s

The induction runs over 4 steps in every proof task. The single-router proof at
2 VCs (both buffer depths) and the router-to-router proof close, with the bypass
path in. The NI proof and the single-router proof at 8 VCs did not finish:
their solvers were still in the last induction step when the runs were
stopped, on a machine whose load average stayed above 40 on 8 cores. Their
results are undecided, which is not a pass, and the known issues list them.
The NI harness has a bounded task (``bmc``, depth 8) that checks the link
properties and every invariant from reset, because its induction does not
close in the time available. The NI link is therefore checked to 8 cycles
only. The times above are wall clock times on that loaded machine.

A fault planted in a copy of the RTL was rejected: an input that returns no
credit for a bypassed flit fails ``InCreditsConserved_A`` in the router and
``CreditConserved_A`` of the link checker in ``rtr_random_2x2`` (team
simulator).

The harnesses drive at most two inputs of a router, and the pair proof uses
one virtual network, so contention between more than two inputs is left to
the router tests.

11. Synthesis and timing
========================

The router alone is synthesized and timed with the ASAP7 RVT libraries at
the slow corner (SS) and the constraints of ``syn/hw_rtr.sdc``, which set a
clock of 2,777 ps. Link inputs and outputs have a maximum delay of 700 ps.
Link inputs may change 20 ps after the clock, and outputs must hold for
50 ps. Paths from ``rst_ni`` are not timed before placement, because the
reset is not yet buffered. The results below are those of ``make
synth-rtr`` on the router's current RTL with the earlier constraints, a
clock of 2,780 ps and minimum delays of 50 ps on every port. The router
was laid out at 2,777 ps by ``make pnr`` (Synthesis and Timing).

==================================  ==============================================================
Figure                              Value
==================================  ==============================================================
Cells                               53,375
Registers                           13,628
Cell area                           7,852 um2
Worst path                          ``la_q`` of the LOCAL input through the bypass rule, the
                                    output arbiter of the EAST output and the VC select to a
                                    credit counter of that output, arrival 2,375 ps
Worst setup slack                   370 ps
Hold                                Not timed before clock tree synthesis
==================================  ==============================================================

The worst path is the switch allocation cycle: lookahead register, bypass
rule, one output arbiter and the VC select. Lookahead inputs (``in_la_i``)
are constrained like the other link inputs.

12. Known limitations
=====================

* A buffered head that is offered while its free-VC queue empties is masked,
  and its input's switch slot is unused in that cycle (section 6.2).
* A lookahead loses whenever its input has a buffered request, even for
  another output (section 6.3).
* ``EP_NONE`` as a destination is delivered to the local port.
* The proofs drive at most two inputs of a router (section 10.4).
