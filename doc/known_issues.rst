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
Fuse programming by host commit,       Third release. A granted record is programmed at once behind the
timing registers and pulse retry       answer, with one pulse a bit and fixed macro timing.
Large build through layout             Third release. The large build is linted, simulated, and
                                       synthesized and timed whole before placement (``make synth``).
                                       Place and route, equivalence of a netlist and a gate-level test
                                       are not run.
Router proofs by induction of the NI   The k-induction of ``rtr_ni.sby`` (task ``prove``) and of the
link and of the 8-VC router            single router with 8 VCs (``rtr_single.sby``, task ``prove_full``)
                                       did not finish within 3,000 s on a loaded machine, so both are
                                       undecided (router document, section 10.4). The NI link's bounded
                                       task of 12 steps found no failure in 8 steps before it was
                                       stopped. ``make formal`` runs every task, these three included.
Line and branch coverage               Every unit now runs at the top level, so coverage of 90% of lines
                                       and branches is due in CI. No coverage run of the whole suite has
                                       been made, and there is no make target for it yet.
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
SCAN payload at full link rate less    0.7619 payload flits a cycle against 0.8889 with 8 clusters
packet overheads, 8 clusters admitted  admitted (``share_fair``, team simulator, with the lookahead
                                       router). The link carried 0.857 flits a cycle, every packet
                                       followed its predecessor with no gap, and each 9-flit packet
                                       held 1 or 2 idle cycles between its head and its tail. The
                                       controller NI injects one SCAN packet at a time on one VC, and
                                       the idle cycles are those in which that VC waits for credits.
                                       Keeping a packet open on each SCAN VC of the hub NI was not
                                       tried with the lookahead router. Before the lookahead router
                                       the figure was 0.5387.
Other clusters' rates move by less     6.93% to 7.14% (``share_isolation``, team simulator, with the
than 2% when one is fenced             lookahead router), against 0.59% to 0.87% with the plain
                                       pipeline. The link carried 0.857 flits a cycle before the stop
                                       and 0.637 after the fence, where the fenced cluster's idle share
                                       alone would leave 0.686. Most of the loss is in the mesh, not
                                       in the slot. Before the stop every 9-flit packet held 1 idle
                                       cycle (first SCAN VC) or 2 (second), whatever its cluster.
                                       After the fence the idle cycles follow the round. Packets to
                                       clusters 0 and 3 hold 1, every packet of the runs to clusters 9
                                       and 10 holds 3, and the mean rose from 1.5 to 2.19. These are
                                       cycles in which the controller NI waits for credits, and their
                                       dependence on the destination points to the credit loop east of
                                       the hub router. At the hub router's west input about 95% of the
                                       controller's flits were buffered rather than bypassed, before
                                       the stop and after the fence alike. The slot at weight 4 held
                                       the link idle for 47 cycles, which follows the slower rate of
                                       the other clusters (about 11.2 cycles a packet). The average no
                                       longer counts the cycles in which an empty NI fills after a
                                       slot. Before that change the figure was 7.35% to 7.56%.
=====================================  ================================================================

3. Failing tests
================

The tests below fail. They run in ``make test`` but do not fail it.

=====================================  ================================================================
Test                                   Reason
=====================================  ================================================================
test ``share_fair``                    Fails its SCAN payload check only (section 2). Every share is
                                       within 0.1% of its weight's, against 3%. On a loaded machine
                                       the team simulator's run also reached the runner's 900 s limit
                                       after printing its figures.
test ``share_isolation``               Fails its rate check after the fence (section 2). The shares
                                       before the stop are within 0.2% of the weights, and the stopped
                                       cluster was fenced 1,176 cycles after it stopped.
=====================================  ================================================================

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
A lookahead loses whenever its input   The bypass rule refuses a lookahead while any buffered flit of its
has a buffered request                 input requests the switch, even for another output, to keep one
                                       request per input a cycle (router document, section 6.3).
A masked head costs its input a        A buffered head offered while its free-VC queue empties is
switch slot                            masked, and its input's slot is unused in that cycle.
Router stream rate below the link      Within a packet one bypassed VC and two buffered VCs fill the
rate across packets                    link, but over 9-flit packets the east link of router (0,0)
                                       carries 0.831 flits a cycle from one source VC and 0.800 from two
                                       buffered streams (``rtr_measure_4x4``). Each packet pays for the
                                       return of all 4 credits of a VC before the next packet takes it
                                       (router test plan, section 6).
Grant bound tested at three inputs     ``rtr_la_conflict`` and ``rtr_head_streams`` check the four-grant
                                       bound at the east output of router (0,0), where three inputs
                                       meet. No test drives four inputs into one output with a waiting
                                       flit, and the bound is checked only in those two tests.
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
RAM wrapper's 128x64 macro path is     ``hw_ram_1p`` maps the DMA's staging buffer to the kit's 64x256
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
