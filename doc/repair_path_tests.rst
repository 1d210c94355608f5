=====================================
Test, Repair and Reboot Test Plan
=====================================

1. Testbench
============

The ``repair`` group of the top-level testbench ``tb_top`` (Host Access
Path Top-Level Tests, section 1) runs hw_top in either build through the
whole repair path: an MBIST run injected by a host finds defects in a cluster
SRAM, the redundancy analyser chooses spares, the local repair cache (LRC)
asks the allocator for them over the mailbox, the allocator grants fuse
records and programs them, and the cache loads the repair chain. A fabric
reset then reads the records back from the fuse macro into the caches.

The top-level harness (Host Access Path Top-Level Tests, section 1.1) holds a JTAG host and an APB host, one
cluster model and one power switch per cluster, and a fuse macro model that
keeps its contents across fabric resets. Each cluster model carries the whole
repair chain of its build, one 40-bit wrapper per SRAM in SRAM order, and
every SRAM has a cell model with stuck-at, transition and coupling defects
behind its wrapper. The power switch raises power good 7.3 ns after it is switched on
and drops it at once, between clock edges.

Expected values come from the reference model and the Interface
Specification. No RTL body is read. One monitor observes the request and
answer streams of each cache inside hw_top by hierarchical reference, only to
measure answer times and to confirm that a stimulus reached its intended
state. The testbench can also hold the REQ or the RSP handshake of a cache
at its ports, by forcing the valid and ready of that stream low on both
sides, as a network interface that is not ready would. A hold delays a
packet and never drops or alters one, and every hold is released at one
falling edge. The group is made of the files listed below.

==============================  ====================================================
File                            Contents
==============================  ====================================================
``tb_top.sv``                   Block ``g_repair``: cache holds, chain and pin
                                monitors and test selection. The cache stream
                                probes, the answer-time monitor's instance and
                                the idle checker sit outside the block.
``tb_repair_host.svh``          Repair models, waits, settings, state checks
``tb_repair_tests.svh``         Boot, repair and reboot test and answer-time test
``tb_repair_cases.svh``         Directed cases
``tb_repair_soft.svh``          Soft repair, fuse commit and repair-gate cases
``tb_repair_gate.svh``          Chain loads under a run, the bounded MBIST wait,
                                report and answer bursts
``tb_repair_latency.sv``        Answer-time monitor
``hw_cluster_model.sv``         Cluster SRAMs and wrappers on the repair chain
``hw_power_switch.sv``          Cluster power switch
``hw_ref_repair.svh``           Analyser rules, cache model and report
                                scoreboard, in ``hw_ref_pkg``
==============================  ====================================================

The host register steps, the injection and the completion-queue reads are
those of the ``path`` group.

2. Reference model
==================

The expected outcome of a run is predicted before the run is injected. The
March model of the SRAM gives the failing words. The analyser rules, written
from the redundancy analyser document (must-repair front end, fail list in
slot order, lane order of the search), give the analysis result, and the
exhaustive solver of the reference model must judge that result valid. The
cache model then takes the result as section 8.7 of the Interface
Specification lays down. It reserves the lowest free entry for each chosen
spare, numbers the requests, and records the reports that it must send. The
allocator model answers each request by the grant rule of the Mailbox
Protocol (section 4.1) and programs the granted records into its own image
of the fuse store.

Where the mesh leaves the order of requests from several clusters free, the
order is taken from the records. Every grant takes the lowest free record, so
the owners and repairs of the granted records, in record order, must form an
interleaving of the clusters' own request sequences. The model then answers
the requests in that order and every other value follows from it.

A report of a cache fills its cluster's report entry in the completion
queue (Interface Specification, section 7). The report scoreboard matches
each one to the cache's next expected report by cluster, tag zero and all
fields, so every report must reach the host in order. Only
``repair_latency_large`` still lets a report match any report expected from
its cluster and writes off the reports never seen as dropped, a leniency
from the design before report entries, and ``repair_report_burst_large``
checks the same burst of refusals strictly.

3. Checks
=========

A state check compares the registers and models listed below with the
reference model.

=====================================  ==============================================
Item                                   Rule
=====================================  ==============================================
``ALLOC_STATUS``, ``ALLOC_COUNTS``,    Equal to the model
``ALLOC_FUSE``, ``ALLOC_ACTIVE[c]``,
``ALLOC_STATE[k]``
``ALLOC_SHADOW[r]``                    Every record that is not free, under the
                                       model's mask (owner and repair while waiting)
Fuse macro contents                    Every record equal to the model's image
Fuse operations                        The boot read is one read of each record in
                                       order. Programming writes and reads equal the
                                       model's sequence, record by record
``LRC_STATUS``                         Equal to the model: boot finished, chain
                                       loaded, no request, sequence number, entries
``LRC_ENTRY[i]``                       Equal to the model. Fuse-loaded entries may
                                       hold their records in any order
``LRC_LAST``, ``LRC_UNREPAIRED``       Equal to the model
``LRC_COUNTS``                         Drops, resends and discards as the test
                                       expects
``LRC_CHAIN``                          Loads equal to the updates that the cluster
                                       model saw since the fabric reset, and ones
                                       equal to what the chain returned in the last
Wrapper repair registers               Every SRAM of every cluster equal to the
                                       cache model's entries, zero without power
``SCHED_STATUS[15:8]``, ``[23:16]``    Reports sent and reports dropped
``IRQ_STATUS``                         Bit 7 raised after programming, then
                                       cleared. Bit 6 never set
=====================================  ==============================================

A cluster whose power falls while the fabric runs is fenced (Interface
Specification, section 10.5). Every test that switches a cluster off while
the fabric runs follows the fence through the steps listed below, with the
values that the specification gives. A cluster that is off when the fabric
leaves reset and has no job is never fenced. ``CL_CTRL`` is read as FENCED
with the power cause (0x12), and with the release pending (0x16).

===========================  ===================================================================
Step                         Checks
===========================  ===================================================================
Drain                        ``CL_CTRL`` polled until FENCED, then equal to FENCED with the
                             power cause alone. ``CL_STATUS`` shows the fence, power good and
                             chain loaded low, every credit home and no REGS or MBIST command
                             outstanding. ``FENCE_STATUS`` shows the cluster alone FENCED.
                             ``IRQ_STATUS`` bit 1 is set, and a write clears it.
Commands while fenced        ``REG_RD``, ``MBIST_RUN`` and ``LRC_CMD`` are each answered by
                             one ``COMPL`` with status FENCED, the unit of the command and
                             info zero (section 8.5)
Release before the load      A release written while power is low, or after power good but
                             before the chain is loaded, is accepted and reads back pending
                             with the cluster FENCED
Load after power good        Once the repair chain shifts after power good and before its
                             update pulse, ``CL_CTRL`` still reads FENCED with the release
                             pending, and ``CL_STATUS`` shows power good high, the fence and
                             chain loaded low
Release                      Every read before ACTIVE shows FENCED with the release pending.
                             ACTIVE is seen only after the repair chain pins have pulsed
                             update since power good. Then ``CL_CTRL`` reads zero,
                             ``CL_STATUS`` shows chain loaded and no fence,
                             ``FENCE_STATUS`` is zero and ``IRQ_STATUS`` bit 1 stays clear
Never fenced                 ``CL_CTRL`` reads zero, ``CL_STATUS`` and ``FENCE_STATUS`` show
                             no fence, ``IRQ_STATUS`` bit 1 is clear, and a release is refused
                             with PSLVERR. With power off, a ``REG_RD`` is answered by
                             ``COMPL`` ABORTED from REGS.
===========================  ===================================================================

Cluster registers of a fenced cluster cannot be read, so the waits for the
cache and the state checks of that cluster come after the release. The
fence steps run in a process of their own, like the other waits and
checks, so that Verilator expands their register accesses once.

The cluster model reports a chain update after any number of shifts other
than the chain length, a shift and update in one cycle, and an access to an
SRAM that does not exist. A pin monitor counts the cycles in which a
cluster's repair chain shifts or updates while ``test_en`` is high on its
SRAM bus, and the tests of a load during a run require none. The idle
checker of ``tb_top`` checks that every output is idle in reset, and that a
cluster's scan, SRAM and repair outputs are idle from the fourth clock edge
after its power good falls, which leaves room for the two-flop synchronizer.

Every failed check calls ``$error`` and is counted. A test ends with one line
``PASS <test>`` or ``FAIL <test>: <count> errors, first: <failure>``.

4. Tests
========

A test is chosen by ``+TEST=<name>``. The tests run from the same reset
sequence, with blank fuses, every cluster powered and the settings at zero.
They are listed below.

===============================  ======  ===========================================================
Test                             Build   Stimulus and checks
===============================  ======  ===========================================================
``repair_boot_small``,           small,  Wafer-sort flow. State checked after the first boot.
``repair_boot_large``            large   Over JTAG: settings of quota 2 and cap 1 with program on
                                         grant and the macro's minimum times, MBIST on SRAM 1 of
                                         cluster 1 (one word with three stuck bits and three
                                         stuck cells of one column, so a row and a column
                                         spare) and on the last
                                         SRAM of the last cluster (one cell, a row spare from the
                                         search). Three grants, programming, state check. Both
                                         runs again over JTAG pass and make no request. Fabric
                                         reset with the fuses kept: boot read, records in the
                                         caches, wrappers loaded, and both runs pass with the
                                         settings back at zero and no request.
``repair_latency_large``         large   Answer times with every cluster requesting
                                         (section 5): 64 refusals, then 64 grants after a commit
                                         of quota 4, each under 400 cycles. Reports, records,
                                         programming and state checked after each phase.
``repair_power_boot``            small   Cluster 2 gets a record and is switched off, which
                                         fences it, and the fabric is reset. The boot reaches
                                         its cache while it is off, its chain never shifts and
                                         its wrappers read zero. ``CL_STATUS[2]`` shows power and
                                         chain loaded low, and the cluster is never fenced: a
                                         ``REG_RD`` is answered ABORTED. After power-up, still
                                         not fenced and with no release, the load puts the
                                         repair into the wrappers, ``CL_STATUS[2]`` shows both
                                         high, and the SRAM passes.
``repair_power_request``         small   Cluster 1 needs four spares. Power falls 60 cycles after
                                         its run leaves the SRAM bus, while a request is
                                         outstanding (confirmed by the monitor), and the cluster
                                         is fenced. A ``REG_RD`` and an ``LRC_CMD`` CLEAR are
                                         answered FENCED. All four requests are answered while it
                                         is off. The release is written after power good and
                                         held until the load after power-up has put all four
                                         into the wrapper.
``repair_unrepairable``          small   Three rows of three stuck bits in one SRAM: report
                                         UNREPAIRABLE, ``LRC_UNREPAIRED`` set, no request, no
                                         record. ``LRC_CMD`` CLEAR clears the mark.
``repair_refuse``                small   Settings at zero: the request for the last SRAM of
                                         cluster 3 is refused with reason
                                         CAP, report REFUSED, entry freed, SRAM marked. After a
                                         commit of quota 1 and a CLEAR the same repair is
                                         granted.
``repair_power_shift``           small   The last SRAM of cluster 3 holds a repair. ``LRC_CMD``
                                         RELOAD, and power falls after 100 shifts:
                                         answered ABORTED, no update, wrapper cleared, cluster
                                         fenced. A ``REG_RD`` and a second RELOAD are answered
                                         FENCED. A release written while power is off stays
                                         pending through the pending load that power-up starts,
                                         which restores the repair. A RELOAD after the release
                                         answers OK and returns the ones of the repair.
``repair_mbist_abort``           small   Power falls 40 cycles into a March C- run, in its first
                                         element: ``COMPL`` ABORTED, cluster fenced, one
                                         discarded analysis in ``LRC_COUNTS``, no request. An
                                         ``MBIST_RUN`` and a ``REG_RD`` are answered FENCED. A
                                         release written while power is off stays pending through
                                         the load after power-up. A whole run then repairs the
                                         SRAM.
``repair_retry_cross``           small   ``LRC_RETRY_TIMEOUT`` of 6 cycles, below the answer time:
                                         every resend is answered again and dropped, resends
                                         equal drops, one record granted, one entry kept.
``repair_first_shift``           small   Fabric reset while a RELOAD shifts, with an APB access
                                         in the first cycle after the reset. Every cache starts a
                                         load within 16 cycles of ``rst_ni`` rising, each load is
                                         exactly one chain length, and the boot restores the
                                         repair.
``repair_soft_rerun``,           small,  Settings of quota 2, program on grant clear, soft-repair
``repair_soft_rerun_large``      large   enable set in cluster 1. A run of SRAM 1 with one stuck
                                         cell and a rerun of the same SRAM are sent back to back.
                                         The first run's repair is entered as a soft entry and
                                         requested, and the rerun waits for the chain load and
                                         passes. One entry, granted, no other request. The record
                                         waits until a fuse commit programs it. Design review T3.
``repair_soft_refuse``,          small,  Settings at zero, enable set in the last cluster. The
``repair_soft_refuse_large``     large   soft entry for a cell of the last SRAM is refused with
                                         CAP and stays soft refused, with report SOFT_REFUSED and
                                         the SRAM not marked. The rerun and a later run pass.
                                         After a fabric reset the entry is gone, the run fails
                                         again, and with the enable clear after reset its request
                                         is refused and the SRAM marked.
``repair_soft_full``,            small,  28 fuse records of the last cluster, on SRAMs 2 to 8,
``repair_soft_full_large``       large   which hold no defect, loaded at boot. With the enable
                                         set, two rows and two cells of SRAM 1 fill the last four
                                         entries as soft entries (refused with CEILING) and the
                                         rerun passes. A cell of the last SRAM then finds no free
                                         entry: NO_ENTRY, SRAM marked, no request.
``repair_boot_mbist``,           small,  Wafer sort with program on grant: SRAM 1 of cluster 1 is
``repair_boot_mbist_large``      large   repaired and its record programmed. The cluster is
                                         switched off across a fabric reset and on again after
                                         it, so its first chain load runs before its cache holds
                                         the record. A run of the SRAM sent during the boot read
                                         waits for the boot's load, passes and makes no request.
                                         Design review T3.
``repair_service``,              small,  Program on grant clear: a row of SRAM 1 in cluster 0 and
``repair_service_large``         large   a cell of SRAM 1 in the last cluster are granted and
                                         wait with no fuse access, and their reruns pass on the
                                         granted entries. A fuse commit programs both (fuse
                                         operations, ``ALLOC_FUSE_RESULT``, interrupt bit 7).
                                         After a fabric reset the records return as fuse-loaded
                                         entries and both SRAMs pass with no request.
``repair_fuse_regs``,            small,  Fuse control, commit, timing and result registers read
``repair_fuse_regs_large``       large   by both hosts at reset and after writes of all ones and
                                         of values by each lock owner in turn. Reserved bits read
                                         zero, writes by the host without the lock and timing
                                         writes of a zero strobe or a short recovery change
                                         nothing. A commit with nothing waiting raises interrupt
                                         bit 7, seen on ``irq_o``, masked by ``IRQ_ENABLE`` and
                                         cleared by a write of one. Over JTAG a second commit
                                         and a timing write during a commit of three records
                                         answer ERROR and set ``fuse_commit_refused``, which
                                         ``ALLOC_CTRL[1]`` clears. A commit during the boot read
                                         answers PSLVERR.
``repair_reload_in_run``         small   SRAM 1 of cluster 1 holds a granted row. A March C- run of
                                         256 words that passes on it, and an ``LRC_CMD`` RELOAD
                                         that the cache takes while the run is on the bus. No
                                         shift or update during the run, one load whose update
                                         follows the run, RELOAD answered OK, the run's answers
                                         those of the unchanged chain.
``repair_grant_in_run``          small   Retry timeout 6 and limit 0 in cluster 1, and its RSP
                                         handshake held. A run of SRAM 1 finds a cell, and its
                                         request reaches the limit (RETRY_LIMIT), which lets the
                                         queued rerun start. A RESTART taken during the rerun
                                         resends the request, which reaches the limit again, and
                                         the hold is released while the rerun is on the bus. The
                                         grant is accepted, its duplicate dropped, no shift or
                                         update during the rerun, and the rerun fails as on the
                                         unchanged chain, so its own result takes the other row.
                                         One resend, one drop, two records, then a run passes.
``repair_wait_bound``            small   The RSP handshake of the last cluster is held from
                                         reset, so its boot never ends. Its ``MBIST_RUN`` must be
                                         answered ``COMPL`` BUSY with info zero 32,768 to 34,768
                                         cycles after the commit, with no run on its bus,
                                         ``MBIST_STATUS`` idle with BUSY and the cluster never
                                         fenced. A run of cluster 0 sent after it is repaired and
                                         answered first. After the release the boot ends and the
                                         cluster repairs an SRAM.
``repair_report_burst_large``    large   Soft repair in every cluster, settings at zero, and one
                                         fault map needing two rows and two columns in SRAM 1 of
                                         each. The REQ handshakes are held until every cache has
                                         entered its four soft entries and holds its first request
                                         (``LRC_STATUS``), then released in one cycle. All 64
                                         requests are refused with ``SOFT_REFUSED`` reports, and
                                         all 64 must reach the host in order with none dropped.
``repair_answer_burst_large``    large   As the previous test with a commit of quota 4 and program
                                         on grant clear: all 64 requests granted, the first
                                         requests of the 16 caches within 8 cycles of each other,
                                         every answer within 400 cycles (section 5).
===============================  ======  ===========================================================

5. Answer times
===============

The requirement is that every spare request is answered within 400 cycles
when all clusters send requests back to back. The answer time of a request is
counted from the cycle in which the cache hands its REQ packet to the network
interface (``req_valid_o`` and ``req_ready_i`` of hw_lrc) to the cycle in
which the matching ``SPARE_GRANT`` or ``SPARE_REFUSE`` reaches the cache
(``rsp_valid_i`` and ``rsp_ready_o``).

In ``repair_latency_large`` every cluster runs March C- on an SRAM whose
defects force two spare rows and two spare columns, so each cache sends four
requests, each as soon as the previous one is answered. The runs are sent
during the boot read, and each waits in its MBIST until its cache reports
repair ready after the chain load that follows the boot. With the settings
at zero all 64 requests are refused. After a commit of quota 4 the runs are
repeated and all 64 are granted, with fuse programming running behind the
answers.

The caches no longer start requesting together. A run command reserves
room for 9 answers in the 32-entry completion queue, so only three run
commands are outstanding at a time, and the others are sent as earlier runs
end. Before the repair gate, the runs ended during a boot read slowed by the
fuse model and the caches held their results until the boot had ended. The
gate now holds every run until after the boot, so the first requests of the
16 caches were handed over within 3,888 cycles of each other, against 87
before.

``repair_answer_burst_large`` makes the caches start together. Every
cluster runs March C- on SRAM 1 with one fault map that needs two spare rows
and two spare columns, with soft repair enabled. A run's ``COMPL`` does not
wait for soft requests, so every run ends while the testbench holds the REQ
handshakes of the 16 caches. Once each cache holds its first request, all
holds are released at one falling edge, and every cache then sends its four
requests back to back. ``repair_report_burst_large`` does the same with the
settings at zero, so all 64 requests are refused and each sends a report.
Their figures are given in section 7.1.

The figures are printed as ``LATENCY`` lines in the test's log by
``make test-team ONLY=repair_latency_large``. The team's simulator gave the
figures listed below, in a run with the runner's time limit raised to
3,600 s, because an earlier run stopped at the 900 s default on a machine at
a load of about 50 on 8 cores. It also passed in Verilator.

===========================  ========  =============  ============  ========
Phase                        Answers   Worst          Mean          Target
===========================  ========  =============  ============  ========
Refused, staggered starts    64        96 cycles      60.0 cycles   400
Granted, after the commit    64        96 cycles      60.0 cycles   400
Both                         128       96 cycles      60.0 cycles   400
===========================  ========  =============  ============  ========

6. Running
==========

``HW_ROOT`` must name the repository root. The Verilator commands for the
small build are the following. The large build adds ``-GMeshX=4 -GMeshY=4
-GSrams=64 -GFuseRecords=128``.

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     -f rtl/hw_top.f -f dv/models/macros.f -f dv/ref/ref.f -f dv/bfm/bfm.f \
     -f dv/models/models.f -f dv/top/tb_top.f --top-module tb_top \
     -Mdir build/toptb/small -j 2
   build/toptb/small/Vtb_top +GROUP=repair +TEST=boot +verilator+seed+81 \
     +verilator+error+limit+1000

7. Results
==========

The tests were last run through the test runner, each at the seed of the
test list, on the shared harness with the fuse commit, the timed fuse port,
soft repair and the MBIST repair gate in the design, on a machine at a load
of 50 to 80 on 8 cores. The results are listed below with the cycles that
the team's simulator ran. A test marked "not run" was not run in that
simulator after these changes. At that load the Verilator builds of the
repair tests, then a testbench of their own, did not finish within the
runner's 900 s limit, and took 2,929 s and 1,119 s with the limit raised to
3,600 s.

==============================  ======  ========  ==========  ==========
Test                            Build   Cycles    Team sim    Verilator
==============================  ======  ========  ==========  ==========
``repair_boot_small``           small   226,593   pass        not run
``repair_boot_large``           large   448,030   pass        not run
``repair_latency_large``        large   140,159   pass        pass
``repair_power_boot``           small   39,714    pass        not run
``repair_power_request``        small   25,250    pass        not run
``repair_unrepairable``         small   19,086    pass        not run
``repair_refuse``               small   21,760    pass        not run
``repair_power_shift``          small   30,639    pass        not run
``repair_mbist_abort``          small   25,673    pass        not run
``repair_retry_cross``          small   12,706    pass        not run
``repair_first_shift``          small   24,003    pass        not run
``repair_soft_rerun``           small   21,764    pass        not run
``repair_soft_rerun_large``     large   100,912   pass        pass
``repair_soft_refuse``          small   40,312    pass        not run
``repair_soft_refuse_large``    large   196,736   pass        not run
``repair_soft_full``            small   30,876    pass        not run
``repair_soft_full_large``      large             time-out    pass
``repair_boot_mbist``           small   23,803    pass        not run
``repair_boot_mbist_large``     large   113,019   pass        not run
``repair_service``              small   45,410    pass        not run
``repair_service_large``        large   204,050   pass        pass
``repair_fuse_regs``            small   78,446    pass        not run
``repair_fuse_regs_large``      large   203,046   pass        not run
==============================  ======  ========  ==========  ==========

``repair_latency_large`` and ``repair_fuse_regs_large``
passed with the runner's time limit raised to 3,600 s (section 5). ``repair_soft_full_large`` stopped at the
900 s limit after the settings commit, with no check failed, and was not run
again in the team's simulator. The Verilator runs of the other tests had not
ended when these results were written.

In ``repair_power_request`` power fell with one request answered and the
second outstanding. In ``repair_retry_cross`` the answer came after 48
cycles, the cache resent the request 6 times and dropped 6 answers. In
``repair_first_shift`` every cache started its load 8 cycles after
``rst_ni`` rose.

The fence times seen in the power tests are listed below. The release
always took effect after the update pulse of the chain load that followed
power good, with the release written while power was off
(``repair_power_shift``, ``repair_mbist_abort``) and after power good
(``repair_power_request``).

===========================  ===================  =====================  ===================
Test                         FENCED after fall    ACTIVE after power     Update to ACTIVE
                                                  good                   seen within
===========================  ===================  =====================  ===================
``repair_power_boot``        31 cycles            not fenced             not fenced
``repair_power_request``     227 cycles           667 cycles             21 cycles
``repair_power_shift``       67 cycles            675 cycles             29 cycles
``repair_mbist_abort``       67 cycles            675 cycles             29 cycles
===========================  ===================  =====================  ===================

Each time is that of the first register read that showed the new state.
Polling starts only after the completion queue has been read and goes in
steps of 20 cycles, so the times are upper bounds.

The Verilator builds of the repair tests, when they were a testbench of
their own, in a fresh build folder through the test runner with two compile
jobs on a shared machine, are listed below. Both are within the 5 minutes
that a testbench build may take.

=======  ============  ============  ==========
Build    Verilation    C++ compile   Total
=======  ============  ============  ==========
small    20.3 s        58.1 s        78.4 s
large    62.2 s        103.5 s       165.7 s
=======  ============  ============  ==========

Coverage was not collected, and each test ran at one seed.

7.1 Chain hold, bounded wait and report entries
------------------------------------------------

The five tests of the chain hold, the bounded MBIST wait and the report and
answer bursts were run in the team's simulator on the design before these
changes and on the design with them, each at the seed of the test list. The
runs went through the test runner, except ``repair_wait_bound`` on the
earlier design and the two large tests on the changed design, which ran the
runner's command outside it because of the wall-time limit (section 7.2).
The results are listed below.

=================================  ======  ======================================  ========================
Test                               Build   Design before the changes               Design with them
=================================  ======  ======================================  ========================
``repair_reload_in_run``           small   fail: 641 shifts and updates during     pass, 24,036 cycles
                                           the run, the RELOAD's update inside
                                           the run
``repair_grant_in_run``            small   fail: the grant's load ran under the    pass, 26,939 cycles
                                           rerun, which then sent failing words
                                           read from the new spare row
``repair_wait_bound``              small   fail: no answer 34,768 cycles after     pass, 54,434 cycles
                                           the commit
``repair_report_burst_large``      large   fail: 32 of 64 reports dropped          pass, 52,334 cycles
``repair_answer_burst_large``      large   pass, 55,622 cycles                     pass, 52,430 cycles
=================================  ======  ======================================  ========================

In Verilator the two small tests of the chain hold failed on the design
before the changes with the same first failures, and the three small tests
passed on the design with them, as did ``repair_soft_full`` with the reads
in turn. The two large tests and ``repair_soft_full_large`` passed in
Verilator on the design with the changes, through the runner, in 107 s,
144 s and 235 s, with the same cycle counts as in the team's simulator. The
large build took 1,976 s to verilate and 1,297 s to compile at a load of 30
to 50, far above the 5 minutes of section 7. In ``repair_reload_in_run``
the RELOAD was taken 237 cycles into a run of 2,569 cycles, and with the
changes its update came 644 cycles after the run ended, which is the load
time less the start cycle. In ``repair_grant_in_run`` the answers were let
through 258 cycles into the rerun. In ``repair_wait_bound`` the ``COMPL``
BUSY was read 32,828 cycles after the commit.

The answer times of the bursts are listed below. The first requests of the
16 caches were handed over in the same cycle in every run.

===============================  ========  =============  ============  ========
Run                              Answers   Worst          Mean          Target
===============================  ========  =============  ============  ========
Refused at once, before          64        100 cycles     40.3 cycles   400
Granted at once, before          64        98 cycles      39.8 cycles   400
Refused at once, with changes    64        88 cycles      40.1 cycles   400
Granted at once, with changes    64        98 cycles      39.8 cycles   400
===============================  ========  =============  ============  ========

``make test-team ONLY=repair_answer_burst_large`` prints these figures. The
requirement was already met before the changes, so this test does not fail
on the earlier design. It replaces the staggered starts of
``repair_latency_large`` as the measurement of the requirement.

7.2 Run time of ``repair_soft_full_large``
-------------------------------------------

``repair_soft_full_large`` spends most of its cycles in its three state
checks, each of which reads 38 cache registers of every cluster through the
completion queue, about nine APB accesses a read. A cluster takes one
register command at a time, and the reads used to go cluster by cluster, so
each waited for the previous round trip. They now go round the clusters.
The registers read and compared are unchanged, as are the completion
entries checked (1,873). Fewer status polls are needed, which lowers the
count of checks that the log prints. Both runs below used the design before
the changes, through the team's simulator at the test list's seed, outside
the runner and on a machine at a load of 30 to 60 on 8 cores.

==================  ========  ============  ===============  ============
Run                 Cycles    APB accesses  Processor time   Wall time
==================  ========  ============  ===============  ============
Reads per cluster   107,912   15,791        not measured     1,009 s
Reads in turn       98,336    14,195        388 s            1,495 s
==================  ========  ============  ===============  ============

The test is bound by the APB accesses, so the reads in turn save 9% of its
cycles. At a load near 50 its wall time stays above the runner's 900 s
limit, as did that of the two burst tests of the large build (811 s and
975 s).
