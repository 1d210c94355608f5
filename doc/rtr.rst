=====================
hw_rtr Router
=====================

1. Design
=========

hw_rtr is the five-port virtual-channel router of the mesh. Every tile uses
the same module, and the router's coordinates arrive on ``x_i`` and ``y_i``,
which are tied at the instance. Each input port holds 8 VCs (4 virtual
networks of 2 VCs) with a 4-flit buffer each. Routing is XY, flow control uses
credits per downstream VC, and both allocators are separable round-robin
allocators.

The router follows the plain virtual-channel pipeline of On-Chip Networks
(router pipeline): buffer write, route computation, VC allocation, switch
allocation, switch traversal and link traversal. A head flit leaves 6 cycles
after it arrives and a body flit 4, at zero load. Link outputs and credit
outputs are driven from flops.

The router is built from the modules listed below.

===================  ==========================================================
Module               Contents
===================  ==========================================================
hw_rtr               Wiring of five input units, five output units and the
                     VC allocator, and the ownership assertions
hw_rtr_input         Link register, 8 VC buffers (hw_fifo), route register,
                     VC state, age bits, VC allocation requests, input stage
                     of switch allocation, switch read register, credit flop
hw_rtr_route         XY route of one head
hw_rtr_vc_alloc      Output stage of the VC allocator, one arbiter per
                     downstream VC
hw_rtr_output        Output stage of switch allocation, credit counters
                     (hw_credit_cnt), downstream VC ownership, crossbar
                     select and link register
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
``in_flit_i``     in    ``link_flit_t`` [NumPorts-1:0]     Flits arriving on each input
``in_credit_o``   out   ``link_credit_t`` [NumPorts-1:0]   Credits returned upstream on each input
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

An unconnected input has ``valid`` and credit ``valid`` tied low. While
``rst_ni`` is low every flit and credit output is low and link inputs are
ignored.

3. Pipeline
===========

The stages below count from the cycle in which a flit is valid on
``in_flit_i`` (cycle 0).

=====  =====================  ===================================================================
Cycle  Stage                  Action
=====  =====================  ===================================================================
0      Link traversal         Flit on the input wires, captured in the link register
1      Buffer write (BW)      Flit written into its VC buffer. A head's destination is copied
                              into the route register. The input stage of switch allocation
                              chooses the VC that requests the switch in cycle 2 or later
2      Route computation      XY route of the head computed and stored with its VC
3      VC allocation          Head requests a downstream VC of its virtual network
4      Switch allocation      Output arbiter grants one input. The flit is read into the
                              switch register, the upstream credit flop is set and the
                              downstream credit is spent
5      Switch traversal       Crossbar select into the output link register
6      Link traversal         Flit valid on ``out_flit_o``
=====  =====================  ===================================================================

A head therefore leaves in cycle 6. A body or tail flit of a packet that
already holds its downstream VC skips route computation and VC allocation, so
it requests the switch in cycle 2 and leaves in cycle 4. Flits that arrive
back to back behind their head leave one a cycle once the head has left,
provided credits are available.

4. Routing
==========

The route is computed once for each head, from the destination endpoint in
the top bits of the head payload (``head_t.dst``). Body and tail flits follow
their head. The output is chosen in the order given below.

=====================================================  ==============
Condition                                              Output
=====================================================  ==============
``dst.x > x_i``                                        EAST
``dst.x < x_i``                                        WEST
``dst.x == x_i`` and ``dst.y > y_i``                   NORTH
``dst.x == x_i`` and ``dst.y < y_i``                   SOUTH
Same router, port ``EP_CLUSTER``                       LOCAL
Same router, port ``EP_CTRL``                          WEST
Same router, port ``EP_ALLOC``                         SOUTH
Same router, port ``EP_NONE``                          LOCAL
=====================================================  ==============

``EP_CTRL`` and ``EP_ALLOC`` exist only at router (0,0). An assertion fires
when a head names them at any other router, because such a packet would
return to the router it came from.

5. Packet order
===============

A head may take a downstream VC only when no older head of the same virtual
network in the same input, bound for the same output, is still waiting. Age
is the order in which the heads were written at the input. Each input keeps
one age bit per virtual network, naming the VC whose head arrived first,
which suffices because a VC buffer holds at most one packet.

An older head counts as waiting until it has won the switch, not only until
it holds a VC. Switch allocation is a separate stage, so a younger head that
took its VC one cycle later could otherwise win the switch first and reach
the next router as the older one. This keeps the order of packets of one
source, destination and virtual network on every link.

6. Flow control and VC ownership
================================

Each output keeps one credit counter per downstream VC (``hw_credit_cnt``),
reset to 4. A flit spends a credit at its switch grant. The downstream router
sets its credit flop in the cycle it grants that flit the switch, so the
credit is on ``in_credit_o`` in the next cycle. The upstream router counts an
arriving credit in the cycle it arrives, in both allocators, without waiting
for the counter. In switch allocation the input stage (section 7.2) offers
the VC that the credit frees, and the flit takes the output arbiter in the
next cycle.

A downstream VC is owned by one input VC from its VC allocation until its
tail wins the switch. It returns to the free pool only when it is not owned
and all 4 credits are back, so the downstream buffer is empty when the next
packet takes it. The last credit counts as back in the cycle it arrives, so a
head can be allocated the VC in that cycle and win the switch in the next.
Packets never share a VC buffer and never interleave within a VC.

6.1 Credit loop
---------------

The credit loop of a buffered body flit is given below, counted from the
upstream switch grant that spends the credit (cycle 0). It is the loop of two
routers on a mesh link at zero load.

=====  ==========  ====================================================================
Cycle  Router      Action
=====  ==========  ====================================================================
0      Upstream    Output arbiter grants the flit. Credit counter decremented, flit
                   read into the switch register
1      Upstream    Crossbar into the output link register
2      Link        Flit valid on ``out_flit_o``
3      Downstream  Flit in the link register and written into its VC buffer. The input
                   stage offers the VC to switch allocation
4      Downstream  Output arbiter grants the flit. It leaves the buffer and the credit
                   flop is set
5      Link        Credit valid on ``in_credit_o``. The upstream input stage offers the
                   VC that it frees
6      Upstream    Output arbiter grants the next flit, which spends the credit
=====  ==========  ====================================================================

One VC therefore streams at most 4 flits in 6 cycles, two thirds of the link
rate, and the two VCs of a virtual network together can fill the link. Two
cases take longer.

* A head spends route computation and VC allocation in the downstream router,
  so its credit returns 2 cycles later and its loop is 8 cycles. The flits
  behind it in the same buffer wait for it, so the first 4 flits of every
  packet see the 8-cycle loop.
* A downstream VC passes to the next packet only when all 4 credits are
  back. The tail's credit arrives in cycle 5 after the tail's grant, the next
  head is allocated the VC in that cycle and wins the switch in cycle 6.

A link between a router and an endpoint is shorter. The endpoint sends a
flit in the cycle after a credit arrives and returns a credit in the cycle
after a flit arrives, so both of its loops are 4 cycles.

6.2 Stream rate
---------------

The ``measure`` test of the router test plan streams 40 SCAN packets of 9
flits from the cluster at (0,0) to the cluster at (1,0), on one VC of the
source or on both. It measures the rate on the injection link and on the
east link of router (0,0), and the smallest gap on that link between a flit
and the flit 4 places behind it in the same packet, which is the credit loop.
The results on the 4 x 4 mesh, in the team's simulator with seeds 1 to 11,
are given below. The two-VC rate takes one of two values, depending on how
the source's random choice interleaves its VCs.

===========================  =================  ==============
Figure                       Measured           Loop limit
===========================  =================  ==============
Body flit loop, one VC       6 cycles           6 cycles
Head loop                    8 cycles           none
One source VC, link rate     0.453              0.67
Two source VCs, link rate    0.789 or 0.822     1.0
===========================  =================  ==============

The loop itself has no bubble. The rates stay below the loop's limits because
every packet is at most 9 flits long, so the costs at its ends are paid every 9
flits. With one source VC, router (0,0) grants the flits of a packet in
cycles 0 to 3, 8 to 11 and 14, behind the head's 8-cycle loop and then the
6-cycle loop. The tail's credit reaches the source in cycle 15, the next head
is on the link in cycle 16 and takes buffer write, route computation, VC
allocation and switch allocation, to be granted in cycle 20. That gives 9
flits in 20 cycles. With two source VCs, the two packets of a pair start
together, share the link and end within a few cycles of each other. Both
downstream VCs are then waiting for their last credits and the next heads
for their route and VC at the same time, so 4 or 5 cycles in 22 or 23 stay
idle. While both VCs are open, the output of router (1,0) to its cluster serves
them in turn, which stretches each VC's loop. These limits are listed in the
known issues.

7. Allocation
=============

7.1 VC allocation
-----------------

VC allocation is separable. In the input stage each head that may request
(section 5) picks the lower-numbered free VC of its virtual network at its
output, from registered state and the arriving credits (section 6). In the
output stage every downstream VC has a
round-robin arbiter over the 5 input ports. The order rule leaves at most one
requester per input, virtual network and output, so the arbiter needs no VC
index. A head that loses tries again in the next cycle.

7.2 Switch allocation
---------------------

Switch allocation is separable and input first. Each input's round-robin
arbiter over its 8 VCs runs one cycle early, in the cycle of the flit's
buffer write, from registered state and the arriving credits. Its choice is
registered, so the switch allocation cycle holds only the round-robin arbiter
over the 5 inputs at each output. A VC is offered when it holds a downstream
VC and both a flit and a credit remain after the request that is already
pending, or when its head is requesting a VC in the same cycle. A head whose
VC allocation fails drops its request, and the input's switch slot is unused
for that cycle. A VC whose only flit loses the output arbiter is offered
again one cycle later, because the input stage assumes that a pending request
wins.

8. Reset
========

``rst_ni`` clears the link registers, VC states, route and age registers,
credit flops, credit counters (to 4), ownership bits and arbiter pointers.
VC buffer contents and the switch read registers are data and are not reset.
The first flit may arrive in the first cycle after reset ends.

9. Assertions
=============

The concurrent assertions below use the house assertion macros and are active
in simulation. The invariants of the proofs (section 10.2) are bound into
every router of the router testbench as well.

==========================  ================  ==============================================================
Assertion                   Module            Checks
==========================  ================  ==============================================================
``InNoWriteWhenFull_A``     hw_rtr_input      No flit is written into a full VC buffer
``InHeadStartsPacket_A``    hw_rtr_input      A head arrives only on a VC with no open packet
``InBodyInPacket_A``        hw_rtr_input      A body or tail arrives only on a VC with an open packet
``InHeadIntoIdleVc_A``      hw_rtr_input      A head arrives only into an empty, idle VC
``InSaHasFlit_A``           hw_rtr_input      A switch request always has a flit in its buffer
``OutCreditOnSend_A``       hw_rtr_output     A flit is sent only with a credit
``OutAllocFree_A``          hw_rtr_output     A head takes only a free downstream VC
``OutSendOnOwned_A``        hw_rtr_output     A flit is sent only on an owned downstream VC
``CreditNoUnderflow_A``     hw_credit_cnt     Counter never goes below 0
``CreditInRange_A``         hw_credit_cnt     Counter stays within 0 to 4
``RtrVcOneOwner_A``         hw_rtr            A downstream VC is held by at most one input VC
``RtrVcBusyOwned_A``        hw_rtr            A downstream VC is busy exactly while it has an owner
``RtrCreditInRange_A``      hw_rtr            Every credit counter is within 0 to 4
``VaOrderOneRequester_A``   hw_rtr_vc_alloc   Two heads of one input and virtual network never ask for one
                                              output together
``RouteHubEndpoint_A``      hw_rtr_route      Controller and allocator endpoints are named only at (0,0)
==========================  ================  ==============================================================

10. Formal proofs
=================

10.1 Properties
---------------

Two properties hold for every VC of every link direction, between two
routers and between a router and an NI.

* Credit conservation: the upstream credit count, plus the flits that have
  spent a credit and are not yet in the downstream buffer (upstream crossbar
  stage, link wires, downstream link register), plus the flits in the
  downstream buffer, plus a credit on the return wires, equals the buffer
  depth.
* No interleaving: a head is written into a downstream VC buffer only when
  the last flit written into it was a tail, or when none was written since
  reset.

The checker ``hw_rtr_link_check`` states both for one link direction. It
takes the upstream credit counters, up to three flight stages, the
downstream buffer counts and the return credit, and follows the packet state
of each VC from the flits written into the buffer. Each property is written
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
                                              only in front of a VC whose head has not left, a
                                              tail only last and with no flit of the VC in the
                                              link register. VC state against buffer count and
                                              route register, packet state against the last
                                              entry, a head in the link register only into an
                                              idle empty VC, a switch request only with a flit
                                              and a credit, routes in range
``hw_rtr_lemmas``          hw_rtr             One holder per downstream VC, busy exactly while
                                              held, every credit back until the holder's head
                                              leaves, crossbar select in range
``hw_rtr_link_check``      none, instanced    Each flight stage framed against the packet state
                                              ahead of it, the packet state after the last stage
                                              equal to the upstream's sent state, a head in
                                              flight with nothing of its VC ahead of it, the
                                              checker's packet state equal to the downstream's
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
and whose credits are all back. Its flit type, VC and payload are free, so
heads are routed to every output. The abstract sink (``hw_rtr_fv_sink``)
frees an entry at any time and returns its credit from a flop. Every output
link of every harness has a sink or a router behind it, and every connected
link has a checker.

==================  ===================================================================
Harness             Set-up
==================  ===================================================================
``hw_rtr_single``   One router at (1,1). Sources on LOCAL and NORTH, sinks on every
                    output
``hw_rtr_pair``     Router A at (1,1) and router B at (2,1), joined by A's EAST output
                    and B's WEST input. Sources on A's LOCAL and NORTH, sinks on A's
                    other outputs and on every output of B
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
the single router is reused and both of its VCs are open at once, a VC of the
router-to-router link takes a second packet, and the NI sends and receives a
tail.

The testbench ``tb_rtr_harness`` (file list ``formal/rtr/harness.f``, test
``rtr_formal_harness``) drives all three harnesses with random stimulus for
20,000 cycles in the simulator, with every property and invariant as a
concurrent assertion. Its NI stimulus keeps the NI's client rules. The router
testbench instantiates ``hw_rtr_link_check`` on every router-to-router link of
the mesh and binds the router invariants into every router, so both
properties and the invariants are checked in every ``rtr_`` test.

10.4 Results
------------

The commands below are run from the repository root (``make formal`` runs
every task of the three files). Their results were measured with these
commands.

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
     - Proved, 61 s
   * - same, task ``prove_small``
     - 2 VCs, 2-flit buffers
     - k-induction
     - Proved, 14 s
   * - same, task ``prove_full``
     - 8 VCs, 4-flit buffers
     - k-induction
     - Proved, 143 s
   * - same, task ``cover``
     - 2 VCs, 4-flit buffers
     - cover
     - Reuse reached at step 14, both VCs open at step 13, 15 s
   * - ``sby -f formal/rtr/rtr_pair.sby``, task ``prove``
     - 2 VCs, 4-flit buffers
     - k-induction
     - Proved, 33 s
   * - same, task ``cover``
     - 2 VCs, 4-flit buffers
     - cover
     - Second packet on a link VC at step 18, 76 s
   * - ``sby -f formal/rtr/rtr_ni.sby``, task ``prove``
     - 8 VCs, 4-flit buffers
     - k-induction
     - Proved, 155 s
   * - same, task ``cover``
     - 8 VCs, 4-flit buffers
     - cover
     - NI sends a tail at step 7 and receives one at step 9, 97 s

The induction runs over 4 steps in every proof task, and 3 steps were found
to be enough for the single-router, pair and NI proofs. The eight tasks took
595 s in all, run one after another on a shared machine whose load varies
the times (the first task ran beside a simulation). Faults planted in a
copy of the RTL were rejected: a router that frees a downstream VC before its
credits are back fails at step 8 of a bounded run of the pair harness, on
the router invariant of section 10.2, and an NI that starts a packet without
all credits back fails at step 6 of a bounded run of the NI harness, on the
link invariant.

The harnesses drive at most two inputs of a router, and the pair proof uses
one virtual network, so contention between more than two inputs is left to
the router tests.

11. Synthesis and timing
========================

The router alone was synthesized and timed at 360 MHz (2,780 ps) with the
ASAP7 RVT libraries at the slow corner (SS) and the constraints of
``syn/hw_rtr.sdc``. Link inputs and outputs have a maximum delay of 700 ps and
a minimum of 50 ps. Paths from ``rst_ni`` are not timed before placement,
because the reset is not yet buffered. ``make synth-rtr`` gives the results
below.

==================================  ==============================================================
Figure                              Value
==================================  ==============================================================
Cells                               52,774
Registers                           13,540
Cell area                           7,760 um2
Worst path                          ``out_credit_i`` (the valid bit of the EAST credit) through
                                    the free flag of a downstream VC, a VC allocation request and
                                    the input stage of switch allocation to ``sa_port_q`` of the
                                    SOUTH input, arrival 2,272 ps including the 700 ps input delay
Worst setup slack                   471 ps
Worst register-to-register path     ``sa_vc_q`` through the output arbiter to a VC buffer count,
                                    arrival 1,884 ps
Register-to-register setup slack    850 ps
Hold                                Not timed before clock tree synthesis
==================================  ==============================================================

12. Second-release additions
============================

The buffered path above stays in place, and each second-release feature is
added beside it as follows.

=============================  ====================================================================
Feature                        Where it goes
=============================  ====================================================================
Lookahead routing              hw_rtr_route moves from the route register stage to the switch
                               stage of the upstream router, where it computes the head's output
                               at the next router into ``head_t.la_port``. The route register is
                               then loaded in the buffer-write cycle from ``la_port``, and the
                               route computation stage is removed.
VC selection                   hw_rtr_output keeps a free-VC queue per virtual network, fed by
                               the ownership and credit state that sets ``free_o`` today. The
                               switch winner for a head takes the queue's head VC, and
                               hw_rtr_vc_alloc is removed.
Speculative switch allocation  The input stage already offers heads that are requesting a VC.
                               These requests reach the output arbiter directly, behind requests
                               of VCs that hold a downstream VC, which win first. A speculative
                               winner without a VC or credit loses its slot.
Lookahead bypass               A lookahead field is added to the link, one cycle ahead of its
                               flit. It joins the output arbiter of hw_rtr_output beside the
                               buffered requests. A winning flit goes from the link register to
                               the crossbar, skipping the buffer. The credit flop is set at the
                               lookahead's grant.
=============================  ====================================================================

13. Known limitations
=====================

* A head whose VC allocation fails costs its input one switch slot in that
  cycle (section 7.2).
* The VC allocator's input stage picks the lower-numbered free VC, so two
  inputs can ask for the same VC while the other one is free. The loser
  retries in the next cycle.
* ``EP_NONE`` as a destination is delivered to the local port.
* A virtual network streams below the credit loop's limits with packets of
  at most 9 flits (section 6.2).
* The proofs drive at most two inputs of a router (section 10.4).
