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
arriving credit in its switch allocation in the same cycle, without waiting
for the counter: the input stage (section 7.2) offers the VC that the credit
frees, and the flit takes the output arbiter in the next cycle.

A downstream VC is owned by one input VC from its VC allocation until its
tail wins the switch. It returns to the free pool only when it is not owned
and all 4 credits are back, so the downstream buffer is empty when the next
packet takes it. Packets never share a VC buffer and never interleave within
a VC.

The credit loop of buffered flits is 6 cycles, counted from the upstream grant
that spends the credit (0): crossbar stage (1), link (2), downstream buffer
write (3), downstream switch grant with the credit flop set (4), credit on the
link while the upstream input stage takes it into account (5), and upstream
switch allocation (6). One VC therefore streams 4 flits in 6 cycles, two
thirds of the link rate, and the two VCs of a virtual network together can
fill the link.

7. Allocation
=============

7.1 VC allocation
-----------------

VC allocation is separable. In the input stage each head that may request
(section 5) picks the lower-numbered free VC of its virtual network at its
output, from registered state. In the output stage every downstream VC has a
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
in simulation.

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

Two harnesses in ``formal/rtr`` hold the proofs. Their flits carry a fixed
head payload, and the flit type and VC are free. The abstract neighbours keep
the link rules: a flit is sent only with a credit, a packet starts only on a
VC whose credits are all back and whose previous tail was sent, and a credit
is returned only for a flit that was received.

======================  ==========================================================================
Harness                 Set-up
======================  ==========================================================================
``hw_rtr_single``       One router at (0,0). Abstract upstream neighbours on LOCAL and NORTH send
                        every packet EAST, to an abstract downstream neighbour that returns
                        credits at any time
``hw_rtr_pair``         Router A at (0,0) and router B at (1,0), joined by A's EAST output and
                        B's WEST input. Sources on A's LOCAL and NORTH, a sink on B's LOCAL
======================  ==========================================================================

The properties hold for every VC of every link in the harness:

* Credit conservation: the upstream credit count, plus the flits in the
  upstream crossbar stage, on the link wires, in the downstream link register
  and in the downstream buffer, plus the credit on the return wires, equals
  the buffer depth.
* No interleaving: once a head is written into a VC, no other head enters
  that VC until the tail has.

In ``hw_rtr_single`` the first property is checked on both input links and on
the output link, so the two halves of a link (the upstream router's output
and the downstream router's input) are each proved against an abstract
partner. The proof is by k-induction. A formal-only invariant strengthens the
properties so that they are inductive: buffer pointers against counts, the
flit types and virtual network of every buffer entry against the VC state,
the abstract sources' packet state against the router, a credit and a flit
behind every switch request, one holder per downstream VC, and the packet
state of the flits in flight against the holder's state. Two cover
statements show that a downstream VC is reused and that both VCs are open at
once, so the proofs are not vacuous.

Each property is written twice in the harnesses: as a clocked assertion of
one expression for the proof (under ``FORMAL``), and as a concurrent
assertion for simulation. The testbench ``tb_rtr_harness`` (file list
``formal/rtr/harness.f``) drives both harnesses with random stimulus for
20,000 cycles in the simulator and passes in both simulators.

The commands below are run from the repository root. Their results were
measured with these commands.

.. list-table::
   :header-rows: 1
   :widths: 38 20 12 30

   * - Command and task
     - Size
     - Method
     - Result
   * - ``sby -f --prefix build/formal/rtr_single formal/rtr/rtr_single.sby``, task ``prove``
     - 2 VCs, depth 4
     - k-induction
     - Proved, unbounded (induction length 4), 19 s
   * - same, task ``prove_small``
     - 2 VCs, depth 2
     - k-induction
     - Proved, unbounded, 15 s
   * - same, task ``prove_full``
     - 8 VCs, depth 4
     - k-induction
     - Proved, unbounded, 80 s
   * - same, task ``cover``
     - 2 VCs, depth 4
     - cover
     - Reuse reached at step 14, both VCs open at step 13
   * - ``sby -f -d build/formal/rtr_pair formal/rtr/rtr_pair.sby``
     - 2 VCs, depth 4
     - BMC
     - No failure within 20 cycles of reset (bounded), 250 s

The harnesses route every packet to one output, so the proofs do not cover
contention between outputs or the route table, which the router test checks.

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
Cells                               52,559
Registers                           13,540
Cell area                           7,751 um2
Worst path                          ``out_credit_i`` (a VC bit of the LOCAL credit) through the
                                    input stage of switch allocation to ``sa_port_q`` of the WEST
                                    input, arrival 2,110 ps including the 700 ps input delay
Worst setup slack                   630 ps
Worst register-to-register path     ``sa_vc_q`` through the output arbiter to a VC buffer count,
                                    arrival 1,826 ps
Register-to-register setup slack    907 ps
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
* The two-router proof is bounded to 20 cycles. The unbounded proofs use one
  router with abstract neighbours.
