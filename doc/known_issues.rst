========================
Haworth-PSN Known Issues
========================

1. Features not built
=====================

The block is built in releases. The features below are specified but not yet
built, or built without a check that the requirements ask for.

=====================================  ================================================================
Feature                                Reason
=====================================  ================================================================
Router lookahead routing, VC           Second release. The router runs the plain five-stage pipeline.
selection, speculative allocation and
lookahead bypass
Fuse programming by host commit,       Third release. A granted record is programmed at once behind the
timing registers and pulse retry       answer, with one pulse a bit and fixed macro timing.
Large build through layout             Third release. The large build is linted, simulated, and
                                       synthesized and timed whole before placement (``make synth``).
                                       Place and route, equivalence of a netlist and a gate-level test
                                       are not run.
Coverage of the whole suite            ``make coverage`` is built and runs in CI after ``make test``, but
                                       it has not been run to its end over the whole suite. The one run
                                       started did not finish on the shared machine, and the figures are
                                       from 95 of the 180 tests (Verification Plan, section 6.5).
Formal proofs of the scheduler and     The job event queue, the admission sum and the DMA's slot
the DMA                                accounting carry concurrent assertions only. No SymbiYosys proof
                                       of them has been written.
=====================================  ================================================================

2. Missed targets
=================

The targets below are not met. Each is printed by its test beside the
requirement's figure.

=====================================  ================================================================
Target                                 Best figure and reason
=====================================  ================================================================
Zero-load latency of 2 cycles a hop    6.00 cycles a hop for heads (``rtr_measure_4x4``). The plain
bypassed, at most 4 buffered           five-stage pipeline has no lookahead bypass, which is second-
                                       release work.
SCAN payload at full link rate less    0.5387 payload flits a cycle against 0.8889 with 8 clusters
packet overheads, 8 clusters admitted  admitted (``share_fair``). The DMA offers a flit every cycle and
                                       the scheduler hands one to the controller NI every cycle, but
                                       each 9-flit packet takes about 15 cycles on the link. The NI
                                       injects one SCAN packet at a time on one VC, whose credit loop
                                       in the plain router pipeline allows about 0.6 flits a cycle. A
                                       trial hub NI that kept one packet open on each SCAN VC raised
                                       the rate to 0.6867, limited then by router (0,0)'s buffers, but
                                       moved the other clusters' rates by 3% at a fence under the
                                       scheduler's pacing rule, so it was not taken in. Two attempts,
                                       best figure 0.6867 (trial), 0.5387 as shipped. The full rate
                                       needs the router's lookahead bypass.
Line and branch coverage of 90%,       Not measured on the whole suite. Best figure, from a partial run
every cover point hit                  of 95 tests: 98.6% of line points and 97.9% of branch points, and
                                       31 of 36 cover points hit (``make coverage``, partial report).
                                       The 5 cover points not hit are the scheduler's fence and power
                                       points, whose large-build tests were outside the run. One
                                       attempt, no directed test added.
=====================================  ================================================================

3. Failing tests
================

The tests below fail. They run in ``make test`` but do not fail it.

=====================================  ================================================================
Test                                   Reason
=====================================  ================================================================
test ``share_fair``                    Fails its SCAN payload check only (section 2). Every share is
                                       within 0.1% of its weight's, against 3%.
=====================================  ================================================================

4. Weaknesses
=============

The following weaknesses are known and not yet mended.

=====================================  ================================================================
Item                                   Reason
=====================================  ================================================================
Stale-request filter of the TAP        Both sides of the crossing share the fabric reset, and the TCK
crossing is unreachable                side clears the request before the clock side leaves reset. The
                                       branch stays as a guard and is excluded from coverage.
Router cover point of VC reselection   ``RtrVcReselectedAtCredit_C`` reads only the router's ports, so it
is a window                            counts a head that leaves on a VC within 3 cycles of the credit
                                       that freed it, not the reselecting cycle itself.
Coverage builds near the time-out      On the shared machine the coverage builds of the small
                                       ``tb_top`` and ``tb_repair`` passed the runner's 900 s time-out.
                                       Builds now have a time-out of 3,600 s of their own.
An outbound NI packet longer than its  Only an assertion catches it. The scheduler refuses CTRL packets
queue would stall injection            over 2 flits, so it cannot occur through the hosts.
Completion queue in flops              32 entries of 81 bits. The single-port RAM wrapper does not suit a
                                       queue that is written and read in one cycle.
LRC reports can be dropped             ``LRC_REPORT`` is an answer without a reservation, queued only
                                       while more than 9 completion-queue entries are free. In
                                       ``repair_latency_large`` 28 of 64 refusal reports were dropped
                                       and counted in ``SCHED_STATUS[23:16]``. The state stays readable
                                       in each cluster's ``LRC_STATUS`` and ``LRC_UNREPAIRED``.
Mailbox models are reduced             The Mailbox Protocol document (model checking) lists what the
                                       reduced models leave out. The models give every cluster one cap.
Router stream rate below the credit    With packets of 9 flits, one source VC streams at 0.453 flits a
loop's figures                         cycle and two at 0.79 to 0.82 (``rtr_measure_4x4``), below the
                                       0.67 and 1.0 that the 6-cycle credit loop allows. Each packet
                                       pays its head's 8-cycle loop and, on one VC, 6 cycles from its
                                       tail's grant to the next head's grant. Two VCs end their
                                       packets together and turn around at once. The router document
                                       (section 6.2) gives the cycles.
Verilator builds of the top-level      Each build takes 46 s to 131 s alone (Verification Plan,
testbenches take up to two minutes     section 2.1), and about 250 s for the large build of
                                       ``tb_repair``. The builds stay this short only while a
                                       testbench calls its host models and its multi-access steps
                                       through the processes described there. Verilator copies a task
                                       into every call, so a testbench that calls the models' tasks
                                       directly from many places builds for tens of minutes.
Top-level testbenches model few SRAMs  ``tb_path`` instantiates at most 10 SRAM models per cluster, so
                                       ``path_large_smoke`` tests SRAM 9 rather than 63. The large
                                       build of ``tb_repair`` gives a cell model only to SRAM 1 of each
                                       cluster and SRAM 63 of cluster 15. Every SRAM wrapper's repair
                                       register is modelled on the chain.
RAM wrapper's 128x64 macro path is    ``hw_ram_1p`` maps the DMA's staging buffer to the kit's 64x256
not simulated                          macro, whose model (dv/models) runs in every top-level test. Its
                                       128x64 mapping is used by no unit and has no model or test.
Weights above 4 are not served in      A cluster holds at most 4 SCAN packets in flight, so a class
proportion                             whose quantum is more than 4 packets waits for credits within
                                       its visit and moves on. Only weights 1 to 4 are measured.
Jobs with chains under 8 cells are     A data packet of such a job reserves up to 8 job event entries
limited by answer reservations         until its credit, and 32 entries are shared by all clusters.
Idle-slot pacing with few clusters     With 4 clusters in the scheduler's own smoke bench, a fenced
                                       cluster moved the others' rates by 3.2% to 7.2%, because the
                                       running average counts the cycles in which the NI holds the
                                       first packet after a slot but cannot yet send it. The top-level
                                       measurement with 8 clusters (``share_isolation``) is within 1%.
                                       A closed-loop rule was tried outside the product and is not in.
Review findings without a test         R4 (reads with no slot beside a full event queue), R5 (a long
                                       chain load behind an LRC command), R8 (a cluster off at reset
                                       with a ready job), R10 (a late log error of an ended job) and
                                       R12 (the deficit cap) of the design review are met by the rules
                                       and assertions only.
Log records dropped under slow writes  Failing results wait for the AXI write channel in a buffer of 8
                                       and are dropped, counted and given sequence numbers when it is
                                       full, so a slow memory can cost log records.
A cluster off at reset is not fenced   Power that is low from reset fences a cluster only once a job is
until a job is ready                   ready for it. Until then its NI answers commands ABORTED.
Top-level harnesses are repeated       ``tb_top``, ``tb_path``, ``tb_repair``, ``tb_job`` and
                                       ``tb_share`` each instantiate hw_top with its host, memory and
                                       cluster models. One shared harness could serve them.
``tb_share`` observes internal nets    The link monitor reads hw_top's mesh and hub link nets and the
                                       hub's hand-over signals by hierarchical names, so a rename
                                       inside hw_top or hw_hub breaks the testbench.
Allocator verify failure meeting a     The allocator tests plant fuse faults only while no request is in
grant is not tested                    flight. A relocation takes the lowest free record in a cycle
                                       without a request, so the record it takes while grants stream in
                                       depends on timing, and the reference model does not predict it.
Allocator answer properties are        No second grant for one request and an answer only for a request
bounded                                sent are checked to 28 cycles on 2 clusters and 4 records
                                       (``make formal``), and the first grant is reachable only at
                                       step 27. Induction does not close, because the properties tie
                                       the caches' sequence numbers to answers held across the
                                       pipeline and the RSP queue. The allocator tests check them in
                                       simulation.
Three mutants fall on assertions       Rows 23 and 24 change a function that only an assertion of
                                       hw_bira calls, and row 27 changes the consequent of an assertion
                                       of hw_alloc. They are killed by those assertions and test no
                                       design logic. The draw now skips whole assertions, but the rows
                                       stay, as the table is only ever added to.
Timing before placement only           ``make synth`` times data pins with ideal clocks and estimated
                                       wires, and does not time hold. The synthesis tool warns that a
                                       change of ``test_mode_i`` reaches reset pins by two paths, which
                                       is harmless while test mode is held static.
=====================================  ================================================================
