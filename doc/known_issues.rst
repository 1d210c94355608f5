========================
Haworth-PSN Known Issues
========================

1. Features not built
=====================

The block is built in releases. The features below are specified but not yet
built. Their outputs are driven idle in the top level and their register
windows answer with an error.

=====================================  ================================================================
Feature                                Reason
=====================================  ================================================================
Pattern DMA (hw_pdma)                  Later work. The AXI master is idle and jobs come only from the hosts.
Job admission under the power budget   Needs the pattern DMA. The rule for a job whose cost exceeds the
                                       budget is in the Interface Specification, section 10.
Weighted sharing of the injection      Host packets are chosen round robin over clusters.
link
Fencing and progress timers            ``fence_o`` is low. A powered-off cluster is still sunk and
                                       answered by its NI, but the scheduler does not fence it. The
                                       LRC's ``chain_loaded`` is shown in ``CL_STATUS[12]`` and waits
                                       for the fence release that will use it.
Router lookahead routing, VC           Second release. The router runs the plain five-stage pipeline.
selection, speculative allocation and
lookahead bypass
Fuse programming by host commit,       Third release. A granted record is programmed at once behind the
timing registers and pulse retry       answer, with one pulse a bit and fixed macro timing.
Fairness and isolation targets         Need weighted sharing, fencing and the DMA.
Large build through layout             Third release. The large build is linted, simulated, and
                                       synthesized and timed whole before placement (``make synth``).
                                       Place and route, equivalence of a netlist and a gate-level test
                                       are not run.
Line and branch coverage               Joins when every unit runs at the top level. No coverage run of
                                       the whole suite has been made.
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
=====================================  ================================================================

3. Failing tests
================

No test of ``make test`` is known to fail. Tests that are listed here with a
``test`` entry run in ``make test`` but do not fail it.

4. Weaknesses
=============

The following weaknesses are known and not yet mended.

=====================================  ================================================================
Item                                   Reason
=====================================  ================================================================
Stale-request filter of the TAP        Both sides of the crossing share the fabric reset, and the TCK
crossing is unreachable                side clears the request before the clock side leaves reset. The
                                       branch stays as a guard and will need a coverage exclusion.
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
RAM wrapper macro path is not          ``hw_ram_1p`` maps arrays over 4,096 bits to the kit's 128x64
simulated                              macro, but no unit uses such an array yet, so the macro branch
                                       has no simulation model and no test.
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
