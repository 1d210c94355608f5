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
Router proofs by induction of the NI   The k-induction of ``rtr_ni.sby`` (task ``prove``) and of the
link and of the 8-VC router            single router with 8 VCs (``rtr_single.sby``, task ``prove_full``)
                                       did not finish within 3,000 s, so both are undecided (router
                                       document, section 10.4). CI's ``make formal`` skips these two
                                       tasks by name and reports them as not proved. The 2-VC router
                                       and the router pair are proved, and the NI link is checked to 8
                                       cycles only (task ``bmc``), since the ninth step alone ran for
                                       over 10 minutes.
Proof of the DMA's staging slots       A staging slot never given twice or lost is checked by the
                                       assertions of hw_pdma_slots in simulation only. The slot lists
                                       take their order from the in-order return of the reads, so a
                                       proof needs the read unit and the slot lists together.
Register test of every register        ``repair_fuse_regs`` tests the allocator's fuse registers from
                                       both hosts and interrupt bit 7. A table-driven test of every
                                       register of the specification from both hosts, and interrupt bits
                                       0 to 6 raised, seen on ``irq_o``, masked and cleared at the top
                                       level, are not written.
Layout of both builds on this          ``make pnr`` lays out every unit of both builds alone. On the RTL
release's RTL                          of this release hw_access (both builds), hw_rtr, hw_ni, hw_mbist,
                                       hw_scanhost, and hw_pdma, hw_sched and hw_alloc of the small
                                       build were laid out, all passing. The other units passed
                                       on the RTL before the router, fuse commit and soft repair changes
                                       and were not laid out again (Synthesis and Timing, section 6). The
                                       glue of hw_hub, hw_tile and hw_top is not laid out.
Gate-level boot, test, repair and      The gate-level test runs the small build's netlist through reset,
reboot test                            IDCODE, the boot read and every chain load. The top-level repair
                                       test binds its monitors to the routers' and tiles' ports, which
                                       the flat netlist lacks, so it does not run on the netlist.
=====================================  ================================================================

2. Missed targets
=================

The targets below are not met. Each is printed by its test beside the
requirement's figure.

=====================================  ================================================================
Target                                 Best figure and reason
=====================================  ================================================================
Line and branch coverage of 90%,       ``make coverage`` over all 226 tests gives 99.0% of line points
every cover point hit                  (950 of 960) and 98.1% of branch points (1,518 of 1,548), above
                                       the target, but 4 of the 36 cover points were never hit:
                                       ``SchedFenceJobEnding_C``, ``SchedPowerFallDraining_C``,
                                       ``SchedPowerFallFenced_C`` and ``TileShiftInRun_C``. The target
                                       fails on them, so ``make coverage`` is not in CI until tests
                                       reach them. One run of the whole suite, no directed test added.
CI script within half an hour on 8     About an hour and a quarter on 8 cores, from its parts run on a
cores and well inside 120 minutes on   clean clone (Verification Plan, section 6.6): the Verilator
2 cores                                pass with coverage builds 23 testbenches in about 20 minutes and
                                       runs for about 17 more. It was not run on 2 cores, where its
                                       processor time of over 4 hours would exceed 120 minutes.
=====================================  ================================================================

3. Failing tests
================

The tests below fail. They run in ``make test`` but do not fail it.

=====================================  ================================================================
Test                                   Reason
=====================================  ================================================================
test ``job_off_at_reset``              Fails in Verilator only. From the random start of seed 120 the
                                       assertion ``CdcReqFieldsStable_A`` of ``hw_access_cdc_tck``
                                       fails at 10 ns, inside the power-up reset and before the test's
                                       own steps. The test's checks pass in both simulators. Whether
                                       the start state or the assertion's reset gating is at fault is
                                       not yet known.
test ``repair_soft_full_large``        Stopped at the test runner's 900 s limit in the team's
                                       simulator, after its settings commit and with no check failed,
                                       on a machine at a load of about 50 on 8 cores. It passed in
                                       Verilator.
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
Verilator builds of the top-level      Each build took 46 s to 131 s alone before the top-level harness
testbenches take up to two minutes     (Verification Plan, section 2.1). With the harness the large
                                       builds verilate in 100 s to 115 s of processor time, and their
                                       compile time has not been measured. The builds stay this short
                                       only while a testbench calls its host models and its
                                       multi-access steps through the processes described there.
                                       Verilator copies a task into every call, so a testbench that
                                       calls the models' tasks directly from many places builds for
                                       tens of minutes.
loop's figures                         cycle and two at 0.79 to 0.82 (``rtr_measure_4x4``), below the
                                       0.67 and 1.0 that the 6-cycle credit loop allows. Each packet
                                       pays its head's 8-cycle loop and, on one VC, 6 cycles from its
                                       tail's grant to the next head's grant. Two VCs end their
                                       packets together and turn around at once. The router document
                                       (section 6.2) gives the cycles.
Grant bound checked in directed tests  The four-grant bound of a waiting flit is checked only in
only                                   ``rtr_la_conflict``, ``rtr_head_streams`` and ``rtr_fan_in``, at
                                       one output of router (0,0) each, and not in the random tests.
testbenches take up to two minutes     section 2.1), and about 250 s for the large build of
                                       ``tb_repair``. The builds stay this short only while a
                                       testbench calls its host models and its multi-access steps
                                       through the processes described there. Verilator copies a task
                                       into every call, so a testbench that calls the models' tasks
                                       directly from many places builds for tens of minutes.
RAM wrapper's 128x64 macro path is     ``hw_ram_1p`` maps the DMA's staging buffer to the kit's 64x256
not simulated                          macro, whose model (dv/models) runs in every top-level test. Its
                                       128x64 mapping is used by no unit and has no model or test.
Weights above 4 are not served in      A cluster holds at most 4 SCAN packets in flight, so a class
proportion                             whose quantum is more than 4 packets waits for credits within
                                       its visit and moves on. Only weights 1 to 4 are measured.
Jobs with chains under 8 cells are     A data packet of such a job reserves up to 8 job event entries
limited by answer reservations         until its credit, and 32 entries are shared by all clusters.
Idle-slot pacing with few clusters     With 4 clusters in the scheduler's own smoke bench, a fenced
                                       cluster moved the others' rates by 3.2% to 7.2%, measured before
                                       the running average stopped counting the cycles in which the NI
                                       fills after a slot. It was not measured again.
Review tests observe from outside      ``job_slots_full`` infers the full job event queue from the answer
                                       reservations of chains of one cell, and reads the staging slots
                                       by polling ``PDMA_STATUS``, so a descriptor read counts as behind
                                       full staging only between two samples that both show 32 slots.
                                       ``share_deficit_cap`` takes the other three clusters to be
                                       eligible at every visit. None of the tests of R4, R5, R8, R10 and
                                       R12 has been run against a design with the finding's fault
                                       planted.
run in Verilator                       ``fence_`` test was run in the team's simulator with the
                                       top-level harness, and the ``tile_mbist`` tests with the new
                                       cluster model. In Verilator only the small build of ``tb_job``
                                       finished building at the machine's load in that round, so the
                                       ``top_``, ``path_``, ``repair_``, ``share_``, ``fence_``,
                                       ``job_all_large`` and ``tile_mbist`` tests, the review tests of
                                       ``tb_share`` included, have not run in Verilator since.
Log records dropped under slow writes  Failing results wait for the AXI write channel in a buffer of 8
                                       and are dropped, counted and given sequence numbers when it is
                                       full, so a slow memory can cost log records.
A cluster off at reset is not fenced   Power that is low from reset fences a cluster only once a job is
until a job is ready                   ready for it. Until then its NI answers commands ABORTED.
Allocator answer properties reach      The formal harness drives the timed fuse port. ``bmc`` checks the
less after the fuse port change        answer properties to 28 cycles, and the first grant now comes at
                                       step 35, so within its depth no grant is answered. The ``cover``
                                       task was deepened from 40 to 64 steps to reach a relocation.
Answer times are measured with         The MBIST repair gate holds every run until after the boot, and the
staggered requests                     completion queue lets three run commands out at a time, so in
                                       ``repair_latency_large`` the 16 caches start requesting over
                                       3,888 cycles instead of together. The worst answer of both phases
                                       was 96 cycles. A way to make all caches request at once under the
                                       gate is not built.
Soft repair ahead of the grant is      A soft entry is shown to be applied without a record only through
seen only through a refusal            a refusal (``repair_soft_refuse``). When a grant follows, the
                                       tests do not check that the chain load came before it.
Fuse timing faults other than a short  The fuse macro model returns random data for a read with a short
pulse are not tested                   strobe or after a short recovery, and weakens a pulse after a
                                       short recovery. No test sets such a timing, so the allocator's
                                       handling of a garbled read-back is not exercised.
One unexplained end of a unit test     In one run of the team's simulator under heavy machine load,
run                                    ``alloc_burst`` stopped without a result line. It passed alone and
                                       in the full run that followed (Allocator Unit Testbench, section
                                       4.1).
Verilator after the fuse port change   the team's simulator only, and the other top-level benches in a
                                       few tests. ``repair_boot_large`` took 2,201 s there on a shared
                                       machine, past the test runner's default time-out of 900 s. The
                                       boot read at the reset read strobe of 63 cycles takes about
                                       8,600 cycles in the large build.
Verilator after the fuse port change   the team's simulator, the small build's repair tests and three
                                       path tests also in Verilator, and the other top-level benches
                                       in a few tests only.
                                       ``repair_boot_large`` took 2,201 s in the team's simulator on a
                                       shared machine, past the test runner's default time-out of
                                       900 s. The boot read at the reset read strobe of 63 cycles
                                       takes about 8,600 cycles in the large build.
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
Scheduler answer properties are        The completion queue and the job event queue never overflowing,
bounded                                every answer holding its reservation, and a report sent with its
                                       credit being queued in its cluster's report entry, are checked
                                       to 10 cycles from reset on 2 clusters (``make formal``),
                                       which fills neither queue. Their induction (``make
                                       formal-full``) was stopped undecided after 20 minutes. Its
                                       lemmas on the queue contents, report credits, SCAN windows and
                                       single reservations close with the others assumed, but the
                                       lemmas that add the reservations of a cluster's commands and
                                       window slots up to the queue totals do not decide. Simulation
                                       checks the properties.
DMA proofs are of single units         The read limit and the log order are proved on hw_pdma_read and
                                       hw_pdma_log alone, with the memory's ordering and beat rule
                                       assumed at the read unit's AXI port.
Four mutants fall on assertions        Rows 23 and 24 change a function that only an assertion of
                                       hw_bira calls, row 27 changes the consequent of an assertion of
                                       hw_alloc, and row 34 changes a credit count that only an
                                       assertion of hw_rtr_input reads. They are killed by those
                                       assertions and test no design logic. Row 37 was drawn for the
                                       router in its place. The rows stay, as the table is only ever
                                       added to.
Timing before placement only           ``make synth`` times data pins with ideal clocks and estimated
                                       wires, and does not time hold. The synthesis tool warns that a
                                       change of ``test_mode_i`` reaches reset pins by two paths, which
                                       is harmless while test mode is held static.
A chain load can still run under an    The gate holds a run's start and its ``COMPL``, not the loads
MBIST run                              that start during the run. A ``RELOAD`` command sent during a run,
                                       and with the soft-repair enable clear a grant that follows a
                                       RESTART of a request stuck at its retry limit, reload the chain
                                       under the run.
An MBIST command waits for the LRC     A run command waits, sending heartbeats, until the LRC's boot is
without bound                          finished and its chain loaded, so a cluster whose boot
                                       distribution never ends keeps its MBIST busy and is not fenced by
                                       the progress timer.
A soft request stuck at its retry      Soft queued entries are requested one at a time behind the
limit holds the later soft requests    outstanding request. They stay applied, but no record is asked
                                       for them until a RESTART or an answer ends the stuck request.
=====================================  ================================================================
