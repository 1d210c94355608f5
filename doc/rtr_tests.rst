===========================
hw_rtr Router Test Plan
===========================

1. Testbench
============

The router testbench ``tb_mesh`` builds a mesh of ``MeshX`` x ``MeshY`` hw_rtr
instances, wired to their neighbours as the Interface Specification (section
5) describes, and runs at 2 x 2 and 4 x 4. An endpoint model sits on every
local port and on the controller and allocator ports of router (0,0). The
other edge ports are left unconnected, with their inputs idle and their
credits tied low. A link monitor watches every input and every output port of
every router, and a scoreboard follows each packet from its source to its
sink. The expected values come from the specification alone, and these checks
read only the router's ports. The design's own link checker and invariants,
which the router document describes with the proofs (section 10), are
instantiated on every router-to-router link and bound into every router as
well. They read the routers' internals and report through their assertions.

The testbench is made of the files listed below.

===========================  ===================================================
File                         Contents
===========================  ===================================================
``tb_mesh.sv``               Mesh, endpoint and monitor instances, tests, watchdog
``tb_mesh_checks.svh``       Timed injection, flit log of every link, grant bound
                             and the VC selection reference
``tb_mesh_pipeline.svh``     Lookahead conflict, head fairness and credit reuse
                             tests
``tb_mesh_measure.svh``      Zero-load latency and stream rate measurements
``hw_rtr_source.sv``         Endpoint model that injects packets on one link
``hw_rtr_sink.sv``           Endpoint model that receives packets from one link
``hw_rtr_link_monitor.sv``   Lookahead, credit, packet and route checks on one link
``hw_rtr_tb_pkg.sv``         Packets, scoreboard, traffic controls, link counters
``hw_rtr_link_check.sv``     Credit conservation and no interleaving on one
                             link direction, with the invariants of the link
``hw_rtr_lemmas.sv``,        Invariants of the router, its input units and
``hw_rtr_input_lemmas.sv``,  the FIFOs, bound into every instance
``hw_fifo_lemmas.sv``
``tb_mesh.f``                File list, used after ``rtl/common.f`` and ``rtl/rtr/rtr.f``
===========================  ===================================================

2. Endpoint models
==================

2.1 Source
----------

A source keeps one packet queue per virtual network and one credit counter
per downstream VC, set to 4 by reset. The oldest queued packet of a virtual
network is bound to a VC of its network only when that VC is free, which
means that the previous packet's tail has been sent and all 4 credits are
back. The next packet of the network is bound only after the head of the
bound one has been sent, so the heads of one virtual network leave in queue
order. Each cycle the source chooses at most one flit, taken at random from
the VCs that hold a credit, and drives its lookahead after that edge and the
flit one cycle later, as an NI does. The lookahead names the route at the
source's own router, which is also written into the head's ``la_port`` field.
A credit is counted at the clock edge that samples it and can be spent by the
flit chosen at that edge. Random idle cycles are
inserted at a per-endpoint rate, and a packet can ask for a minimum gap
between its flits.

2.2 Sink
--------

A sink holds a 4-flit buffer per VC, matching the router's view of the
downstream buffer, and drains at most one flit a cycle at a per-endpoint
random rate. The credit of a drained flit is driven after the edge at which
the flit leaves the buffer. Backpressure is applied by draining slowly or by
holding chosen VCs, whose credits are then withheld. The scoreboard checks
every flit as it arrives, before the buffer.

3. Checks
=========

Every check below reports through ``$error`` and is counted. A test prints
``PASS <test>`` only when no check failed. Otherwise it prints
``FAIL <test>: <first failure>`` and ends with ``$fatal``. A watchdog ends
every test with ``$fatal`` after a fixed number of cycles.

==========================  ===================================================
Check                       Rule
==========================  ===================================================
Delivery                    Every packet sent is delivered once, at the
                            endpoint named by its ``dst`` field
Contents                    Every flit keeps its type, virtual network, error
                            bit and payload. The head's ``la_port`` field is
                            not compared, because every sender rewrites it.
                            A body or tail that arrives on a VC whose packet
                            has no record is an error.
Length                      A packet ends with its tail after ``len`` flits
No interleaving             On every link and at every sink, a head opens a
                            VC that is not open and body and tail flits arrive
                            only on an open VC
Order                       Heads of one source, destination and virtual
                            network reach the sink in the order in which they
                            left the source
Route                       A head leaves each router by the XY port for its
                            destination
Credits                     On every link and VC, flits sent minus credits
                            returned stays within 0 to 4. A flit needs a credit
                            returned in an earlier cycle, and a credit needs a
                            flit sent in an earlier cycle.
VC reuse                    A head takes a VC only after the previous tail has
                            been sent and all 4 credits are back
Drain                       After the traffic ends, no packet is in flight, no
                            VC is open and every credit is back, and 50 more
                            cycles pass with no flit on any link
Unconnected ports           No flit leaves on an unconnected port and no credit
                            returns on one
Reset                       Every lookahead, flit and credit valid is low at
                            each clock edge inside reset
Known values                No valid, flit or credit is unknown after reset
Lookahead                   Every flit follows its lookahead by exactly one
                            cycle, with the same type, virtual network and VC.
                            A head's lookahead port is the XY route at the
                            receiving router, or LOCAL towards an endpoint,
                            and equals its ``la_port`` field. A body or tail
                            carries its head's port.
VC selection                At every router output a reference free-VC queue
                            per virtual network holds VC 0 then VC 1 after
                            reset. A VC rejoins the tail of its queue in the
                            cycle its last credit arrives after its tail and
                            can be taken from the next cycle. A head seen on
                            the link took its VC two cycles earlier and must
                            have taken the queue's head VC.
Link invariants             Credit conservation and no interleaving on every
                            router-to-router link, and the proofs' invariants
                            in every router, as concurrent assertions of the
                            design
==========================  ===================================================

4. Tests
========

A test is chosen by the plusarg ``+TEST=<name>`` and the mesh size by the
parameters ``MeshX`` and ``MeshY``. All tests use fixed seeds. The tests are
listed below.

================  ==========================================================
Test              Stimulus
================  ==========================================================
``random``        Random packets of 1 to 9 flits on all four virtual
                  networks from every endpoint to every other endpoint, a
                  quarter of them to the controller and the allocator.
                  Idle rates, drain rates and VC holds change every 400
                  cycles. 1,000 packets an endpoint at 2 x 2 and 300 at
                  4 x 4 (``+PACKETS=<n>`` overrides).
``reset``         Random traffic with the reset asserted twice in
                  mid-traffic, between clock edges. Every endpoint then
                  sends a lookahead in the first cycle after the reset ends
                  and its flit in the second, followed by random traffic to
                  the drain.
``random_init``   The routers start from random flop values (run with the
                  simulator's random start option) and are held in reset
                  from time zero. Every endpoint sends a lookahead in the
                  first cycle after the reset, followed by random traffic.
``overtake``      At router (1,0), two RSP packets of one flow, from cluster
                  (1,0) to cluster (1,1), wait on input VCs 0 and 1 while
                  both downstream RSP VCs of the north port wait for credits
                  that the sink withholds. One downstream VC is then freed.
                  The older packet must be delivered first. The four rounds
                  cover both input VCs for the older packet and both
                  downstream VCs.
``isolation``     Both RSP VCs of the sink at cluster (1,1) are held while
                  every endpoint sends RSP packets to it and CTRL, SCAN and
                  REQ packets to random endpoints. Every CTRL, SCAN and REQ
                  packet must be delivered while RSP stays blocked, and at
                  most one RSP packet a held VC may reach the sink.
``la_conflict``   At router (0,0) the cluster, the allocator and the
                  controller send packets of 3 and 9 flits to cluster
                  (1,0), so all meet at the east output. In each of 36
                  rounds two sources send in one cycle, so that one
                  lookahead loses while the other streams, and the third
                  sends 1 to 3 cycles later, over every order of the
                  three sources.
``head_streams``  The controller and the allocator stream 9-flit packets
                  to cluster (1,0) through the east output of router (0,0)
                  while cluster (0,0) sends REQ packets of 1 and 2 flits
                  into the same output, at spacings of 5 to 12 cycles, in
                  8 rounds.
``fan_in``        The controller, the allocator and cluster (1,0) stream
                  9-flit packets to cluster (0,0), so three streams meet
                  at the local output of router (0,0), while cluster
                  (0,1) sends REQ packets of 1 and 2 flits into it on the
                  fourth input, at spacings of 5 to 12 cycles, in 8
                  rounds.
``credit_reuse``  Short RSP packets from three inputs of router (0,0) to
                  cluster (1,0) with a sink that drains every cycle, then
                  with one that drains 40% of cycles, then 9-flit SCAN
                  packets behind the slow sink, so that VCs are freed and
                  taken again and stalled VCs restart on a returning
                  credit.
``measure``       Zero-load latency on the corner-to-corner route with the
                  bypass and with the bypass held off at every router, and
                  the stream rates of one bypassed VC and of two buffered
                  VCs on the east link of router (0,0), as ``MEASURE <name>
                  <value>`` lines with their targets.
================  ==========================================================

The ``la_conflict``, ``head_streams`` and ``fan_in`` tests log every flit on
every link and then check, at the east output of router (0,0) or at its local
output for ``fan_in``, that every buffered flit was granted within four
grants of that output. A flit is taken to request
from two cycles after it is on the input link, or from the cycle after the
previous grant of its input, and the grants of other inputs from then until
its own grant are counted. The router document's pipeline gives these
offsets, and the stimulus keeps every flit supplied with credits and free VCs,
so only the output arbiter can hold it. ``la_conflict`` also counts the cases
in which two flits of different inputs reached the output in one cycle while a
buffered flit of the third waited, and those in which the loser's next flit
arrived in the following cycle, and fails if either count is zero. A loser's
next flit must leave after the loser. ``head_streams`` and ``fan_in`` fail if no
buffered head met flits of two other inputs within two cycles of its first
request.
``credit_reuse`` fails unless the VC selection reference saw a VC taken in
the cycle after its last credit, a VC freed in the cycle another was taken,
and a VC stalled on credits send in the earliest cycle after its credit.

The ``measure`` test checks the requirements' zero-load latency and the
stream rates that the router document derives from its credit loops. A
latency is counted from the cycle in which the head is valid on the source
link to the cycle in which it is valid on the sink link, and divided by the
routers crossed (7 on the corner-to-corner route). Bypassed heads and a tail
sent 100 cycles behind its head must take at most 2 cycles a router in both
directions. For the buffered figure, a one-flit packet is first sent along
the route from the controller to cluster (3,3), which leaves the route's input
last in every output's rotation. The measured head is then met at every
router, in the cycle of its arrival, by a one-flit packet for the same output
from another input, so its lookahead loses at each router. It must take more
than 2 and at most 4 cycles at every router.

The one-VC stream sends 12 packets of 9 flits on one source VC from cluster
(0,0) to cluster (1,0). Every flit must be bypassed at routers (0,0) and
(1,0), and the 9 flits of each packet must cross the east link of router
(0,0) in 9 consecutive cycles. The credit loop is reported as the smallest
gap between a flit and the flit 4 places behind it. The two-VC stream sends
10 packets of 9 flits each from the controller to cluster (1,0) and from the
allocator to cluster (1,1), so both SCAN VCs of the east link are open
together. Each new SCAN head on the link triggers two one-flit packets from
cluster (1,1) to cluster (1,0), which meet the stream at router (1,0) and push
it off the bypass. The rate is taken over the stretches in which both VCs
are open and every flit is buffered at router (1,0), and must be 1. At least
40 such cycles must be seen.

5. Running
==========

``HW_ROOT`` must name the repository root. The Verilator commands for the
2 x 2 mesh are the following (4 x 4 uses ``-GMeshX=4 -GMeshY=4``).

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal \
     -f rtl/common.f -f rtl/rtr/rtr.f -f dv/rtr/tb_mesh.f \
     --top-module tb_mesh -GMeshX=2 -GMeshY=2 -Mdir build/rtrtb/2x2 -o sim
   build/rtrtb/2x2/sim +TEST=random +verilator+seed+1 +verilator+error+limit+1000
   build/rtrtb/2x2/sim +TEST=random_init +verilator+seed+1 +verilator+rand+reset+2

Verilator builds the 2 x 2 testbench in about 1.5 minutes and the 4 x 4 one
in about 4 minutes with the runner's settings, most of it in compiling the
router model. The
error limit lets a failing test report every failure and its final line.
Without it the first ``$error`` stops the run. Two plusargs help to follow a
failure: ``+TRACE_ID=<packet>`` prints every flit of one packet on every link,
and ``+TRACE_LINK=<link>`` prints every flit and credit of one link, where the
link number is ``(router * 5 + port) * 2``, plus 1 for the router's output.
The commands of the team simulator are kept with the other tool commands in
tools/.

6. Results
==========

The router tests of the test list were run with Verilator 5.052 and with the
team simulator, on the seeds that the list gives, through the test runner
(``make test-team ONLY=rtr_`` and its Verilator counterpart), on the router
with the lookahead pipeline. The ``random_init`` runs used each simulator's
random start option. The results are listed below. The ``harness`` row is the
test ``rtr_formal_harness``, which runs ``tb_rtr_harness`` (router document,
section 10.3). The run times were taken on a shared machine under heavy load
and only compare the tests with each other. Under that load the Verilator build of the 4 x 4
testbench compiled for 1,073 s, past the runner's default limit of 900 s, so
its last run was made through the runner with ``--timeout 2400``.

=======================  ========  ==========  ==========  ==================
Test                     Mesh      Verilator   Team sim    Verilator run time
=======================  ========  ==========  ==========  ==================
``random``               2 x 2     pass        pass        11.6 s
``random``               4 x 4     pass        pass        53.5 s
``reset``                2 x 2     pass        pass        1.5 s
``reset``                4 x 4     pass        pass        17.2 s
``random_init``          2 x 2     pass        pass        0.7 s
``random_init``          4 x 4     pass        pass        7.9 s
``overtake``             2 x 2     pass        pass        0.4 s
``overtake``             4 x 4     pass        pass        3.2 s
``isolation``            2 x 2     pass        pass        0.6 s
``isolation``            4 x 4     pass        pass        12.6 s
``la_conflict``          2 x 2     pass        pass        1.3 s
``la_conflict``          4 x 4     pass        pass        12.6 s
``head_streams``         2 x 2     pass        pass        2.2 s
``head_streams``         4 x 4     pass        pass        6.1 s
``fan_in``               2 x 2     pass        pass        2.9 s
``fan_in``               4 x 4     pass        pass        10.1 s
``credit_reuse``         2 x 2     pass        pass        5.3 s
``credit_reuse``         4 x 4     pass        pass        27.2 s
``measure``              4 x 4     pass        pass        4.4 s
``harness``              none      pass        pass        3.8 s
=======================  ========  ==========  ==========  ==================

The figures of the directed tests are listed below, the same in both
simulators unless two values are given (team simulator first). The grant
counts are the most grants that other inputs took while one buffered flit
waited, against a bound of 3. With four inputs at one output, ``fan_in``
reaches the bound. Before the
losing request was kept (design review, finding L1), ``la_conflict`` failed
in Verilator with a 3-flit packet's tail that waited for 14 grants.

==================================================  ============  ============
Figure                                              2 x 2         4 x 4
==================================================  ============  ============
``la_conflict``, most other grants                  2             2
``la_conflict``, conflicts with a flit waiting      86            86
``la_conflict``, losers followed back to back       69            69
``head_streams``, most other grants                 2             2
``head_streams``, contested buffered heads          61 or 60      56 or 57
``fan_in``, most other grants                       3             3
``fan_in``, contested buffered heads                68 or 69      68 or 71
``credit_reuse``, VC taken one cycle after freeing  1003          1026 or 1001
``credit_reuse``, VC freed as another is taken      143 or 142    131 or 134
``credit_reuse``, VC sent right after its credit    625 or 638    628 or 598
``credit_reuse``, VC selection mismatches           0             0
==================================================  ============  ============

The figures of the ``measure`` test on the 4 x 4 mesh are listed below beside
their targets. The corner-to-corner route crosses 7 routers, from the
controller at (0,0) to cluster (3,3) and back. The latency targets are the
requirements'. The stream targets are the router document's (section 5.3).
The overall stream rates are given for information.

====================================================  =====================  ================
Figure                                                Measured               Target
====================================================  =====================  ================
Bypassed head, controller to (3,3)                    14 cycles, 2.00 a hop  2 a hop
Bypassed head, (3,3) to controller                    14 cycles, 2.00 a hop  2 a hop
Bypassed body flit, both directions                   2.00 a hop             2 a hop
Buffered head, controller to (3,3)                    28 cycles, 4 at each   at most 4 a hop
                                                      of the 7 routers
One bypassed VC, link rate within a packet            1.000                  1.0
One bypassed VC, credit loop                          4 cycles               4
Two buffered VCs, link rate while both are open       1.000 over 84 cycles   1.0
                                                      (75 in Verilator)
One source VC, overall link rate of 12 packets        0.831                  none
Two buffered VCs, overall link rate of 20 packets     0.800 (0.804 in        none
                                                      Verilator)
====================================================  =====================  ================

Within a packet the link is full on both paths. The overall rates stay lower
because each packet pays at its ends. With one source VC the source binds
the next packet only when all 4 credits of its VC are back, about 2 cycles
after the tail leaves. With two streams, a packet's next head waits until a
downstream VC has all its credits back, which takes 6 cycles after a buffered
tail, while the other VC streams alone at 4 flits in 6 cycles. The one-flit
packets that hold the stream off the bypass also take slots at router (1,0).
