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
Spare allocator and fuse programming   Later work. REQ packets are sunk at the allocator endpoint and no
                                       RSP is sent. The fuse macro is idle.
BIRA and LRC                           Later work. The repair chain is idle and LRC commands are taken
                                       without an answer.
Job admission under the power budget   Needs the pattern DMA. The rule for a job whose cost exceeds the
                                       budget is in the Interface Specification, section 10.
Weighted sharing of the injection      Host packets are chosen round robin over clusters.
link
Fencing and progress timers            ``fence_o`` is low. A powered-off cluster is still sunk and
                                       answered by its NI, but the scheduler does not fence it.
Router lookahead routing, VC           Second release. The router runs the plain five-stage pipeline.
selection, speculative allocation and
lookahead bypass
Fairness, isolation and mailbox        Need weighted sharing, fencing, the DMA and the allocator.
targets
Large build through layout             Third release. The large build is linted and simulated.
=====================================  ================================================================

2. Failing tests
================

No test of ``make test`` is known to fail. Tests that are listed here with a
``test`` entry run in ``make test`` but do not fail it.

3. Weaknesses
=============

The following weaknesses are known and not yet mended.

=====================================  ================================================================
Item                                   Reason
=====================================  ================================================================
Stale-request filter of the TAP        Both sides of the crossing share the fabric reset, and the TCK
crossing is unreachable                side clears the request before the clock side leaves reset. The
                                       branch stays as a guard and will need a coverage exclusion.
No timing constraints for the TAP      The request fields and answer data need a maximum delay of one
crossing                               ``clk_i`` period without a hold check. No block-level SDC holds
                                       them yet.
An outbound NI packet longer than its  Only an assertion catches it. The scheduler refuses CTRL packets
queue would stall injection            over 2 flits, so it cannot occur through the hosts.
Completion queue in flops              32 entries of 81 bits. The single-port RAM wrapper does not suit a
                                       queue that is written and read in one cycle.
Mailbox models are reduced             The Mailbox Protocol document (model checking) lists what the
                                       reduced models leave out.
Router stream rate below the credit    With packets of 9 flits, one source VC streams at 0.453 flits a
loop's figures                         cycle and two at 0.79 to 0.82 (``rtr_measure_4x4``), below the
                                       0.67 and 1.0 that the 6-cycle credit loop allows. Each packet
                                       pays its head's 8-cycle loop and, on one VC, 6 cycles from its
                                       tail's grant to the next head's grant. Two VCs end their
                                       packets together and turn around at once. The router document
                                       (section 6.2) gives the cycles.
Verilator builds of the top-level      The build of ``tb_top`` takes about 15 minutes, mostly in
testbenches are slow                   compiling the testbench's own process, and its 15 tests pass in
                                       ``make test-verilator-top``, outside the per-landing CI. The
                                       build of ``tb_path`` did not finish within the runner's 900 s
                                       limit, in Verilator's optimization passes, so the 11 path tests
                                       fail there as not built and have run only in the team's
                                       simulator.
RAM wrapper macro path is not          ``hw_ram_1p`` maps arrays over 4,096 bits to the kit's 128x64
simulated                              macro, but no unit uses such an array yet, so the macro branch
                                       has no simulation model and no test.
Path testbench models 10 SRAMs a       ``tb_path`` instantiates at most 10 SRAM models per cluster to
cluster                                keep the large build's run short, so ``path_large_smoke`` tests
                                       SRAM 9 rather than 63.
Allocator verify failure meeting a     The allocator tests plant fuse faults only while no request is in
grant is not tested                    flight. A relocation takes the lowest free record in a cycle
                                       without a request, so the record it takes while grants stream in
                                       depends on timing, and the reference model does not predict it.
=====================================  ================================================================
