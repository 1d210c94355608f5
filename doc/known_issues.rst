========================
Haworth-PSN Known Issues
========================

1. Features not built
=====================

The block is built in releases. The features below are not yet built, or
built without a check that the requirements ask for.

=====================================  ================================================================
Feature                                Reason
=====================================  ================================================================
Router proofs by induction of the NI   The k-induction of ``rtr_ni.sby`` (task ``prove``) and of the
link and of the 8-VC router            single router with 8 VCs (``rtr_single.sby``, task
                                       ``prove_full``) was stopped after 3,000 s in runs of the proof
                                       files outside make, so both are undecided (router document,
                                       section 10.4). They run in ``make formal-full`` with a limit of
                                       14,400 s, and ``make formal``, which CI runs, names them as not
                                       run (Verification Plan, section 5). The 2-VC router and the
                                       router pair are proved, and the NI link is checked to 8 cycles
                                       only (task ``bmc``), since the ninth step alone ran for over 10
                                       minutes.
Glue of hw_hub and hw_top not laid     ``make pnr`` lays out every unit of both builds alone, and hw_tile
out alone                              whole, and all 18 passed on the budgets between units in two
                                       runs (Synthesis and Timing, section 6). The glue of hw_hub
                                       outside its units and that of hw_top (reset and power
                                       synchronizers) is not laid out alone, so its wires are
                                       allowances, and the paths between the hub's units, such as the
                                       DMA's offer into the scheduler, are timed whole only before
                                       placement (``make synth``).
Features planned after the third       Broadcast of one scan pattern to many clusters, a scan
release                                decompressor and response compactor in each scan host, logic
                                       BIST with PRPG and MISR in each cluster, IEEE 1500 wrappers
                                       around the clusters, and SRAM ECC error logs that feed soft
                                       repair are not built. The Scan Broadcast document specifies
                                       the first, and the Interface Specification describes none yet.
=====================================  ================================================================

2. Missed targets
=================

No target of the requirements is missed on the current RTL. ``make synth``
passed at 2,777 ps with 46.5 ps of worst setup slack before placement
(hw_pdma), and ``SYNTH_SEED=1 make synth`` with 41.8 ps (hw_sched). These
margins are smaller than the spread seen between draws (Synthesis and
Timing, sections 4 and 5).

3. Failing tests
================

Tests listed here run in ``make test`` but do not fail it. No test is
listed at present.

4. Weaknesses
=============

The following weaknesses are known and not yet mended.

=====================================  ================================================================
Item                                   Reason
=====================================  ================================================================
Stale-request filter of the TAP        Both sides of the crossing share the fabric reset, and the TCK
crossing is unreachable                side clears the request before the clock side leaves reset. The
                                       branch stays as a guard and is excluded from coverage.
Router cover point of VC reselection   ``RtrVcReselectedAtCredit_C`` reads only the router's ports, so
is a window                            it counts a head that leaves on a VC within 3 cycles of the
                                       credit that freed it, not the reselecting cycle itself.
An outbound NI packet longer than its  Only an assertion catches it. The scheduler refuses CTRL packets
queue would stall injection            over 2 flits, so it cannot occur through the hosts.
Answer queues in flops                 The completion queue holds 32 answer entries and one report
                                       entry a cluster (36 in the small build, 48 in the large) of 82
                                       bits, and the job event queue 16 answer entries and one end
                                       entry a cluster (68 and 272) of 50 bits, the large build's in
                                       four banks. The single-port RAM wrapper does not suit a queue
                                       that is written and read in one cycle.
Mailbox models are reduced             The Mailbox Protocol document (section 10.3) lists what the
                                       reduced models leave out. The models give every cluster one cap.
A lookahead loses whenever its input   The bypass rule refuses a lookahead while any buffered flit of
has a buffered request                 its input requests the switch, even for another output, to keep
                                       one request per input a cycle (router document, section 6.3).
A masked head costs its input a        A buffered head offered while its free-VC queue empties is
switch slot                            masked, and its input's slot is unused in that cycle.
Router stream rate below the link      Within a packet one bypassed VC and two buffered VCs fill the
rate across packets                    link, but over 9-flit packets the east link of router (0,0)
                                       carries 0.831 flits a cycle from one source VC and 0.800 from
                                       two buffered streams (0.804 in Verilator), as
                                       ``rtr_measure_4x4`` gives in ``make test``. Each packet pays for
                                       the return of all 4 credits of a VC before the next packet takes
                                       it (router test plan, section 6).
Verilator builds of the top-level      The large build of ``tb_top`` took 975 s of processor time in
testbench are long                     ``make test-verilator`` without coverage (``JOBS=2``), 232 s of
                                       it verilation, and needed 135 MB of C++ and 9.3 GB of memory.
                                       The small build took 577 s, 60 MB and 5.7 GB (Verification Plan,
                                       section 2.1). Verilator emits the code of each of the 16 tiles
                                       for its own instance. A tile verilated once as a hierarchical
                                       block cut the large build by about 142 s of processor time but
                                       made the runs about 10% slower, so it is not kept (Verification
                                       Plan, section 2.1.1). The builds keep to these figures only
                                       while the testbench calls its host models and its multi-access
                                       steps through the processes described there, because Verilator
                                       copies a task into every call.
Runs of the merged top-level           In the team's simulator, ``share_deficit_cap`` runs 24 s to 27 s
testbench are slower in the team's     from a compiled build against 8 s to 9.5 s before the merge, and
simulator                              ``repair_boot_small`` 17.6 s against 14.0 s. ``top_regs`` is
                                       unchanged. Builds without the cache holds, without the other
                                       groups, with a fixed clock period, with the plain path model and
                                       a fixed fuse idle level, or with the group's tests started from
                                       an initial block of their own were as slow, so the cause is not
                                       known. A second pair of runs, by processor time, gave
                                       ``repair_boot_small`` 13.5 s against 11.7 s, ``job_regs`` 6.7 s
                                       against 5.1 s and ``share_deficit_cap`` about the same, so how
                                       much slower the runs are is not settled either. The 95 top-level
                                       tests of ``make test-team`` took 6,202 s of processor time
                                       (Verification Plan, section 2.1).
Grant bound checked in directed tests  The four-grant bound of a waiting flit is checked only in
only                                   ``rtr_la_conflict_2x2``, ``rtr_head_streams_2x2``,
                                       ``rtr_fan_in_2x2`` and their 4x4 forms, at one output of router
                                       (0,0) each, and not in the random tests.
RAM wrapper's 128x64 macro path is     ``hw_ram_1p`` maps the DMA's staging buffer to the kit's 64x256
not simulated                          macro, whose model (dv/models) runs in every top-level test. Its
                                       128x64 mapping is used by no unit and has no model or test.
Weights above 4 are not served in      A cluster holds at most 4 SCAN packets in flight, so a class
proportion                             whose quantum is more than 4 packets waits for credits within
                                       its visit and moves on. Only weights 1 to 4 are measured.
Jobs with chains under 8 cells are     A data packet of such a job reserves up to 8 job event entries
limited by answer reservations         until its credit, and each cluster has 16 entries.
Review tests observe from outside      ``job_slots_full`` infers each cluster's full answer entries
                                       from the reservations of chains of one cell, and reads the staging
                                       slots by polling ``PDMA_STATUS``, so a descriptor read counts as
                                       behind full staging only between two samples that both show 32
                                       slots. ``share_deficit_cap`` takes the other three clusters to
                                       be eligible at every visit. None of the tests of R4, R5, R8, R10
                                       and R12 has been run against a design with the finding's fault
                                       planted.
JTAG passes of the register tables     ``job_reg_table`` runs every hub register from JTAG once, the
are partial                            first entry of each array only, and writes each RW register with
                                       one value and its reset value from JTAG. ``job_cluster_regs``
                                       runs only the NI's registers and ``LRC_CONFIG`` from JTAG, and
                                       ``job_reg_table_large`` leaves JTAG out (Host Access Path
                                       Top-Level Tests, sections 7.1 and 7.2).
Log records dropped under slow writes  Failing results wait for the AXI write channel in a buffer of 8
                                       and are dropped, counted and given sequence numbers when it is
                                       full, so a slow memory can cost log records.
A cluster off at reset is not fenced   Power that is low from reset fences a cluster only once a job is
until a job is ready                   ready for it. Until then its NI answers commands ABORTED.
Soft repair ahead of the grant is      A soft entry is shown to be applied without a record only
seen only through a refusal            through a refusal (``repair_soft_refuse``). When a grant
                                       follows, the tests do not check that the chain load came before
                                       it.
Fuse timing faults other than a short  The fuse macro model returns random data for a read with a short
pulse are not tested                   strobe or after a short recovery, and weakens a pulse after a
                                       short recovery. No test sets such a timing, so the allocator's
                                       handling of a garbled read-back is not exercised.
One unexplained end of a unit test     In one run of the team's simulator under heavy machine load,
run                                    ``alloc_burst`` stopped without a result line. It passed alone
                                       and in the full run that followed (Allocator Unit Testbench,
                                       section 4.1).
Allocator verify failure meeting a     The allocator tests plant fuse faults only while no request is
grant is not tested                    in flight. A relocation takes the lowest free record in a cycle
                                       without a request, so the record it takes while grants stream in
                                       depends on timing, and the reference model does not predict it.
A grant that finds no free record is   ``reserve_broken`` has two causes. ``job_irq_alloc`` raises it
not raised at the top level            at the top level by a record lost after the boot that leaves
                                       fewer free records than the unused quota. The other cause, a
                                       grant from the reservation that finds no free record and is
                                       refused with NO_RECORD, is reached in the allocator's unit
                                       tests only.
Allocator proofs cover 2 clusters and  The ownership, boot and answer properties are proved by
4 records                              k-induction on 2 clusters and 4 records (8 for the quota), with
                                       caches that send at most three copies of a request, tagged with
                                       the current, previous or two-behind sequence number (``make
                                       formal``). The larger builds rely on the unit testbench's answer
                                       assertions and the RTL's assertions. The answer assertions sit
                                       in the allocator's unit testbench, so the top-level tests do not
                                       run them.
Scheduler answer properties are        The completion queue and the job event queue never overflowing,
bounded                                every answer holding its reservation, and a report sent with its
                                       credit being queued in its cluster's report entry, are checked
                                       to 10 cycles from reset on 2 clusters (``make formal``), which
                                       fills neither queue. Their induction (task ``answers``, ``make
                                       formal-full``) was stopped undecided after 20 minutes. Its
                                       lemmas on the queue contents, report credits, SCAN windows and
                                       single reservations close with the others assumed, but the
                                       lemmas that add the reservations of a cluster's commands and
                                       window slots up to the queue totals do not decide. Simulation
                                       checks the properties.
DMA staging slots are checked to 11    The ``slots`` task of ``make formal`` checks on hw_pdma_read,
cycles                                 hw_pdma_slots and hw_pdma_stage together that a slot is
                                       allocated only when free and that every completion, take and
                                       release finds its slot reading, ready or taken, with invariants
                                       on each slot's holder and list place, to 11 cycles from reset
                                       only. Induction over one step with those invariants was stopped
                                       after 10 minutes without an answer. ``SlotsConserved_A`` is
                                       checked in simulation only, and room in the stage's queues is
                                       assumed.
DMA proofs are of single units         The read limit and the log order are proved on hw_pdma_read and
                                       hw_pdma_log alone. The slot properties are checked on the read
                                       side, slot lists and stage together, bounded. The memory's
                                       ordering and beat rule are assumed at the read unit's AXI port.
Five mutants fall on assertions        Rows 23 and 24 change a function that only an assertion of
                                       hw_bira calls, row 27 changes the consequent of an assertion of
                                       hw_alloc, row 34 changes a credit count that only an assertion
                                       of hw_rtr_input reads, and row 41 changes the reset value of a
                                       flag that only the assertions of hw_sched_stream read. They are
                                       killed by those assertions and test no design logic. Row 37 was
                                       drawn for the router in place of row 34, and row 44 for the
                                       scheduler in place of row 41. The rows stay, as the table is
                                       only ever added to.
Timing before placement only           ``make synth`` times data pins with ideal clocks and estimated
                                       wires, and does not time hold. The synthesis tool warns that a
                                       change of ``test_mode_i`` reaches reset pins by two paths, which
                                       is harmless while test mode is held static.
Thin margins in hw_pdma                ``make synth`` gave hw_pdma 46.5 ps of setup slack before
                                       placement on the current RTL, the least of any unit, and
                                       synthesis seed 1 gave it 266.9 ps. In layout its least setup
                                       slack at WC is 14.8 ps in the small build, on the job event
                                       input (``event_i``, a registered input of 100 ps), and 16.0 ps
                                       in the large build, on a ring's stop output (``job_stop_o``)
                                       (Synthesis and Timing, sections 4, 5 and 6.4). The take is
                                       registered, and both ends pass their layouts on its budget
                                       (section 8.3).
Synthesis slack moves between runs     The slack of a unit in ``make synth`` moves between runs whose
                                       sources differ only in another unit: hw_pdma, whose sources did
                                       not change, gave 304.8 ps before the scheduler's answer
                                       allowance and 46.5 ps on the current RTL, and hw_rtr, unchanged
                                       since release 1.0, has given from 37.3 ps to 172.2 ps. Two runs
                                       on the same sources give the same netlist. A second draw with
                                       synthesis seed 1 on the current RTL moved the slack of a unit by
                                       up to 220 ps (hw_pdma), that of hw_sched from 78.8 ps to 41.8 ps
                                       and that of hw_rtr from 172.2 ps to 85.0 ps (Synthesis and
                                       Timing, section 4). Both seeds pass, but hw_sched, hw_pdma,
                                       hw_alloc and hw_rtr have no margin before placement that a
                                       change elsewhere keeps.
A soft request stuck at its retry      Soft queued entries are requested one at a time behind the
limit holds the later soft requests    outstanding request. They stay applied, but no record is asked
                                       for them until a RESTART or an answer ends the stuck request.
A cluster whose reports are not read   Each cache holds one report credit, returned when a host pops
holds its own results                  its report. While the host reads none, the cache's results and
                                       requests wait behind its report queue, and its MBIST waits after
                                       a run, sending heartbeats, so the cluster is not fenced. Other
                                       clusters are not held (``job_report_flood``).
An MBIST wait longer than 32,768       A run command that waits 64 heartbeats for the repair cache ends
cycles ends BUSY                       with status BUSY and no run, also when the wait is legitimate,
                                       for example behind long retry settings of the cache. The host
                                       must send the command again.
Burst tests force the caches'          ``repair_answer_burst_large`` and ``repair_report_burst_large``
handshakes                             make the 16 caches start together only by holding their REQ and
                                       RSP handshakes in the testbench and releasing them at one edge,
                                       because each ``MBIST_RUN`` reserves 9 completion-queue entries
                                       and only three run at a time. ``repair_answer_burst_large`` also
                                       passed on the design before the report entries.
Report flood far from the sink's rate  ``job_report_flood`` adds about 8 messages a run to the
                                       controller's inbound stream, so it shows that reports are kept
                                       apart from answers and held by the credit, not how the sink
                                       behaves at full rate. No planted fault was run against it.
CTRL packets wait for gaps in the      The controller NI gives an open SCAN packet's flits the link
SCAN stream                            before CTRL flits. A CTRL flit then waits at most (27S - 9)/(S -
                                       9) cycles for S of 10 or more (85 at the reset value of 13). At
                                       S = 9 there is no bound while every slot carries a 9-flit packet
                                       and the first hop takes a flit every cycle, and the cluster's
                                       progress timer counts meanwhile. In the routers CTRL packets can
                                       still lengthen a SCAN credit wait by 2 flits.
Slot length margin                     At S = 12 a launch slipped once in about 16,000 from reset in
                                       the sharing tests (``make test-team``, Scheduler, section 11.4),
                                       so the reset value is 13. A route with longer credit waits than
                                       those of the sharing tests can still slip, and each slip is
                                       counted in ``SLOT_STATUS``.
Slot sequence compared in steady       The slot sequence is compared with the reference model only
windows only                           while every measured cluster is backlogged with 9-flit packets
                                       (``share_fair``, ``share_isolation``,
                                       ``share_isolation_mid_turn``). The turns that hold a job's
                                       ``SCAN_SETUP``, the cycles between the stop and the fence of
                                       ``share_isolation``, the weight change of ``share_weights`` and
                                       host SCAN packets are not compared. The model's fence in
                                       ``share_isolation_mid_turn`` is placed after the cluster's last
                                       packet launched, because the scheduler's fence output is not
                                       probed. No planted fault has been run against the comparison. A
                                       slip in the cycle of a ``SLOT_CTRL`` write, and a refused write
                                       leaving the count unchanged, are not tested, because the tests
                                       cannot place a write in a given cycle.
Slow large repair tests under load     ``repair_soft_full_large`` runs 98,336 cycles, limited by the
                                       APB accesses of its state checks. On 2 cores with nothing else
                                       running it took 232 s in the team's simulator. Run outside the
                                       test runner at a machine load of 30 to 60 on 8 cores, it took
                                       1,495 s of wall time (388 s of processor time) in the team's
                                       simulator, past the runner's limit of 900 s a test, and the two
                                       burst tests of the large build took 811 s and 975 s (Test,
                                       Repair and Reboot Test Plan, section 7.2). The three run in the
                                       team's simulator only in ``make test-full`` (section 5).
Long Verilator runs near the runner's  With coverage, ``share_isolation`` took 715 s of processor time
limit                                  in the Verilator pass of the CI script on 8 cores
                                       (``make test-verilator``), and the other 400,000-cycle sharing
                                       runs are as long. On a loaded machine ``share_polled`` reached
                                       the runner's former limit of 900 s a test without coverage, so
                                       the limit is now 1,800 s, and each test's cycle watchdog stays
                                       the check for a hang. A machine over twice as slow can still end
                                       them at the limit, which fails the test.
Bounded NI link proof under load       At a load average of about 30 on 8 cores, task ``bmc`` of
                                       ``rtr_ni.sby`` was still in step 7 of its 8 steps when ``make
                                       formal`` ended it at 1,200 s, which fails the target. Two runs
                                       on the same solver model ended so. Its time on an idle machine
                                       is not recorded.
Log buffer under slow writes with      Design review finding R3 (one cluster's failing patterns behind
other clusters streaming               slow log writes) is tested by ``pdma_log_wrap``, which runs one
                                       cluster at a 20-cycle write latency and checks the records
                                       dropped and counted at a full log ring. No test holds the log
                                       writes until the buffer of 8 records is full while other
                                       clusters stream their patterns, so that other clusters are not
                                       stalled then is not checked by a test.
Reset release timed per unit only      Each unit's layout times the release of the fabric reset as
                                       recovery and removal, with the input delay of its budget, so
                                       the reset tree of hw_top and hw_hub is an allowance and not a
                                       layout. The synthesis constraints still cut every reset pin
                                       (Synthesis and Timing, sections 6 and 8).
Mutant draws record no seed            ``scripts/mutants.py draw`` takes a seed, but the table keeps
                                       no seed of earlier draws, so a draw cannot be repeated from the
                                       table alone. The draw skips the reset condition line of a flop
                                       but not the assignments of its reset branch, so a reset value
                                       can be drawn (row 41 is one).
Held slots checked by ports and        The sharing tests see only the scheduler's ports and registers,
assertions only                        so they do not check that each held slot came while its class
                                       had no credit, answer allowance or answer room.
                                       ``DrrHeldClass_A`` and the slot proof check it inside the
                                       scheduler. Held turns waiting for answer room, a held host SCAN
                                       packet and the saturation of ``SLOT_IDLE`` are not driven by a
                                       test, and the held slot with which every job starts is not
                                       compared with the reference model (Weighted Sharing and Fencing
                                       Test Plan, section 5.5).
Lead of a held slot rests on the       A held slot is placed within 4 cycles of the next slot start for
DMA's head timing                      a cluster class, because a packet chosen earlier takes that slot
                                       under the head timing of the Interface Specification, section
                                       14.8. The slot proof treats the DMA as free, so only
                                       ``pace_ready_phase`` checks that a packet chosen 4 cycles ahead
                                       is launched in time. At its seed one phase of the slot saw a
                                       single take with the lane idle.
Exact answer counts checked on         ``job_answers_3``, ``_8``, ``_9`` and ``_2048`` and the DMA unit
completed packets                      test check every packet's count, but the unit test judges
                                       exactness only for jobs whose every result arrived, and
                                       packets answered by an error COMPL are not judged.
Take after a withdrawn offer proved    The ring's take, error and stop in adjacent cycles are checked
by no proof                            by assertions and ``pdma_take_at_error`` only. No DMA proof
                                       includes the ring engine.
Skew between the units' clock trees    The hold budget leaves 30 ps for skew between the clock trees
is not checked                         of two units, which the top's clock tree must meet. hw_top is
                                       not laid out, so no step checks it, and the outputs of the glue
                                       registers of hw_hub and hw_top (reset and power synchronizers)
                                       are not checked against the 50 ps hold of a source.
Answer allowance costs throughput on   Each slot lends its cluster ``S / 4`` answer entries, so a
short chains                           cluster whose job runs chains of 1 cell fills at most 13 of
                                       every 32 of its slots with packets at ``S = 13``, and one on
                                       chains of 2 cells 13 of every 16, also when the answer room
                                       could hold more (Interface Specification, section 10.3). The
                                       weight-4 cluster of ``share_room`` carries 0.0999 payload flits
                                       a cycle and that of ``share_room_l2`` 0.2005, the allowance's
                                       bound.
A held turn can lose a slot at S of    The design review worked a case in which a cluster held for a
10 or 11                               credit at S = 10 or 11 is chosen fewer than 4 cycles before a
                                       slot, after the cycle in which its held slot could have been
                                       placed, so the slot carries neither (Design Review, section 13,
                                       finding A5). Its turn then takes one slot more than its weight,
                                       and the round's length changes across a fence. The isolation
                                       tests run at S = 13 and the S sweep rows at 9 to 12 measure the
                                       rates only. Not mended.
Fence time depends on the phase of     A cluster's scan timer runs only while one of its packets is
the stop                               uncredited, so a cluster that stops just after the credit of its
                                       last packet is fenced only after its next launch plus the
                                       timeout. On the RTL before the answer allowance, a sweep of the
                                       stop time of share_room_fence_large_c4 measured 2,049 cycles
                                       once, against the 2,048 of the requirement. On the current RTL a
                                       weight-1 cluster on chains of 1 cell launches at least once in
                                       every 3 of its turns (780 cycles in the large build), and the
                                       listed rows measure 1,059 to 1,250 cycles, but no sweep was run.
Completion queue shared by the hosts'  The completion queue's 32 answer entries are reserved by host
commands                               packets of every cluster. Three MBIST_RUN commands to different
                                       clusters reserve 27 of them until their COMPL, for up to about
                                       80,000 cycles, and a fourth cluster's MBIST_RUN stays pending
                                       meanwhile. The host's later commits are then refused, because
                                       each host has one pending packet (Interface Specification,
                                       section 10.1). Four host SCAN packets to a cluster whose chains
                                       accept slowly can likewise hold all 32 (Design Review, section
                                       14, finding B2). Not mended, and no test runs the case.
A host packet pending for a job's      A host SCAN packet for a cluster with an admitted job waits
cluster holds the host                 until the job has ended, and no write withdraws it, so every
                                       further commit of that host is refused for the whole job (Design
                                       Review, section 14, finding B3). Not mended, and no test runs
                                       the case.
Scan Broadcast document assumes        The Scan Broadcast document (sections 2.3, 2.5 and 9.2) still
shared answer entries                  gives the group 32 answer entries shared by all clusters and
                                       bounds a group's members by them. It does not say in which
                                       cluster's entries a group packet reserves (Design Review,
                                       section 14, finding B8). The broadcast is not built.
=====================================  ================================================================

5. Held-back runs and waivers
=============================

The runs and coverage points below are left out of ``make test``, ``make
formal`` or the coverage figures, or waived, each for the reason given. No
mutant is waived, and dv/mutants_equiv.tsv names none. Rows 16 to 19 and 29
left dv/mutants.tsv because their lines were gone or the row did not build
(Verification Plan, section 4).

=====================================  ================================================================
Item                                   Reason
=====================================  ================================================================
Each test in one simulator in make      ``make test`` runs each test once, in the simulator of its row
test                                   (Verification Plan, section 2.3). The large build of ``tb_top``,
                                       ``tb_gate``, ``path_scan_jtag``, five other small-build
                                       top-level tests and the unit testbenches other than
                                       ``tb_bira``, ``tb_ni`` and the small builds of ``tb_alloc``
                                       and ``tb_lrc`` run in the team's simulator alone, and the rest
                                       in Verilator alone. A fault that one simulator shows and the
                                       other does not is therefore found in CI only for the tests of
                                       that simulator. In particular the large Verilator build of
                                       ``tb_top`` is built and run only by ``make test-full`` and
                                       ``make test-verilator``. The coverage figures count only the
                                       Verilator runs of ``make test``.
Slot length sweep in make test-full    The 16 rows ``share_fair_s9`` to ``share_polled_s12`` run the
only                                   sharing tests at S = 9 to 12 to choose the reset slot length.
                                       They print the other clusters' rate change, the slips and the
                                       SCAN payload without judging them, since the shorter lengths are
                                       expected to miss them. They run only in ``make test-full``, in
                                       both simulators, and ``make coverage`` does not count them. The
                                       sweep was last run on the first RTL of the slot grid and not on
                                       the merged design (Weighted Sharing and Fencing Test Plan,
                                       section 5.4).
Inductions left out of make formal     ``make formal`` names ``rtr_single`` task ``prove_full``,
                                       ``rtr_ni`` task ``prove`` and ``sched`` task ``answers`` as not
                                       run, and ``make formal-full`` runs them with its longer limit
                                       (``FORMAL_FULL_TIMEOUT``). None of them has decided in a
                                       recorded run (sections 1 and 4).
Unreachable state defaults excluded    dv/cover/exclusions.tsv leaves out the default arm of the state
from coverage                          machines of the TAP crossing, the TAP controller, the fuse
                                       controller, the allocator's settings commit, the DMA's ring
                                       fetch, the scheduler's fence, the analyser, the repair chain,
                                       the cache's command state and the MBIST. Each state register is
                                       reset and loaded only with listed states, so the arm cannot be
                                       reached (Verification Plan, section 6.3). The stale-request
                                       filter of the TAP crossing is the other exclusion (section 4).
Lint rules waived                      rtl/lint.vlt turns off two Verilator rules. SYNCASYNCNET is off
                                       for the whole design, because the assertions use the
                                       asynchronous reset in disable iff, which Verilator reads as a
                                       synchronous use. UNUSEDPARAM is off in the packages, whose
                                       register map constants are used by some units only.
=====================================  ================================================================
