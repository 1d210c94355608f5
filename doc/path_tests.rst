===================================
Host-to-Cluster Path Test Plan
===================================

1. Testbench
============

The path tests form the ``path`` group of the top-level testbench
``tb_top`` (Host Access Path Top-Level Tests, section 1), which runs the
top-level harness in either build, with a JTAG host, an APB host and one
cluster model per cluster. Every test drives
the main test path from a host register interface: packets are staged in
``INJ_DATA``, committed by ``INJ_COMMIT``, injected by the scheduler, carried
by the routers to a cluster's network interface and executed by its register
unit, scan host or MBIST. The answers are read back from the completion queue
through ``CQ_STATUS``, ``CQ_INFO``, ``CQ_FIELDS``, ``CQ_DATA`` and
``CQ_POP``. No pattern DMA job is used. The fuse macro is left unanswered,
so the allocator stays in its boot read and the repair caches stay idle, and
the DMA, allocator and caches are not tested here.

Expected values come from the reference model and from the Interface
Specification alone. The RTL of the hub, the network interface, the routers
and the tile units is not read. The group is made of the files listed
below.

==========================  ====================================================
File                        Contents
==========================  ====================================================
``tb_top.sv``               Block ``g_path``: test selection,
                            inside block ``g_mesh``, which holds the path
                            host, the models and the MBIST run monitor of the
                            ``path``, ``repair`` and ``share`` groups
``tb_path_host.svh``        Register access, injection, completion reads,
                            status sweeps, packet and cluster helpers
``tb_path_mbist.svh``       MBIST tests
``tb_path_scan.svh``        Scan and all-cluster tests
``tb_path_reset.svh``       Lock, commit, reset, random-start and large-build
                            tests
``tb_path_malformed.svh``   Malformed command and scan test mode tests
``hw_ref_path.svh``         Path part of the reference model, in ``hw_ref_pkg``
==========================  ====================================================

The three groups of ``g_mesh`` share one path model, of the class that the
``repair`` group needs (``hw_ref_repair_path``). It checks every completion
entry but a cache report as the plain path model does, and a cache report
that no test expects is refused as unexpected by either model.

2. Reference model
==================

The path model keeps every packet from its commit to its last answer. A
packet is built with its flits, its virtual network, its unit and the list of
answers it must cause, and the model also knows how many answers it can cause
at most. Answers to commands are matched by cluster and tag in commit order,
field by field under a mask, and two-flit answers also by their data word.
Scan results are handed to the scan scoreboard of the run named by the tag.
MBIST answers come from the March model run on the same SRAM with the same
defects. An answer that matches no open packet is an error.

The answers expected for each command are listed below.

===============  =====  =======================================  ========
Command          Unit   Answers in order                         At most
===============  =====  =======================================  ========
``REG_WR``       REGS   ``COMPL`` OK, or ERROR when refused      1
``REG_RD``       REGS   ``RD_DATA``, or ``COMPL`` ERROR          1
``MBIST_RUN``    MBIST  ``MBIST_FAIL`` for each of the first 8   9
                        failing words, then ``COMPL`` with the
                        status and the failing-word count
Malformed        REGS   ``COMPL`` ERROR, or FENCED while its     1
                        cluster is fenced
``SCAN_SETUP``   scan   none, or ``COMPL`` ERROR when refused    1
``SCAN_DATA``    scan   one ``SCAN_RESULT`` for each pattern     8
                        whose unload window ends in the packet,
                        or ``COMPL`` ERROR outside a run
===============  =====  =======================================  ========

The ``unit`` field of a ``COMPL`` caused by a SCAN packet is not compared,
because a SCAN packet is not a command of a unit. The model takes a CTRL
packet's unit and answer bound from its type and length together, so a
``MBIST_RUN`` or ``LRC_CMD`` of 2 flits belongs to REGS with one answer.

The model also checks the scheduler's registers against what it knows. The
rules are listed below.

===================  ==========================================================
Register             Rule
===================  ==========================================================
``INJ_STATUS``       Pending only with a packet committed. The injected count
                     equals the commits whose packet has left. The error bit
                     is zero until a commit is refused, one right after it,
                     and not compared afterwards.
``CL_STATUS[c]``     Power good, fenced only while the test holds the cluster
                     fenced, at most 4 credits of each kind.
                     A unit bit (REGS, MBIST, LRC) is set only while the model
                     has a command of that unit open. When the completion
                     queue reads empty after ``CL_STATUS``, an injected and
                     unanswered command must have its bit set, and the SCAN
                     credits at home are at most 4 less the SCAN packets
                     whose results have not all arrived.
``SCHED_STATUS``     Entries reserved plus entries queued never exceed 32,
                     checked while no packet is pending. Zero when quiet.
Quiet                After the last answer: 4 CTRL and 4 SCAN credits and no
                     unit bit on every cluster, no entry queued or reserved,
                     interrupt status bits 0 and 1 clear.
===================  ==========================================================

3. Checks of the testbench
==========================

The cluster models hold a cell model on every SRAM of every cluster. A
monitor counts MBIST runs on each cluster's SRAM test bus by the rising and
falling edges of ``test_en``. The idle checker of ``tb_top`` (Host Access
Path Top-Level Tests, section 1) checks at every clock edge inside the
fabric reset that every scan, SRAM and repair output, every AXI valid and the
fuse request are zero and that ``PREADY`` is low. It also checks a cluster's
scan, SRAM and repair outputs while its power good is low, although no test
of the group switches a cluster off. The cluster models report
SRAM requests without ``test_en``, to SRAMs that do not exist or outside the
programmed geometry, and scan shift and capture together. The JTAG host
checks ``tdo_oe_o`` in every Shift state and the APB host times out after
10,000 cycles without ``PREADY``.

Every failed check calls ``$error`` and is counted. A test ends with one line
``PASS <test>`` or ``FAIL <test>: <count> errors, first: <failure>``, after a
line that gives the cycles run, the checks made and the accesses of each
host, and then calls ``$finish``. A watchdog ends a test that runs past its
cycle limit (``+WATCHDOG=<cycles>`` overrides it) with a ``FAIL`` line.

4. Tests
========

A test is chosen by ``+TEST=<name>``. ``+SEED=<n>`` reseeds the stimulus,
which otherwise follows the simulator's seed, and ``+VERBOSE`` prints every
completion entry. The tests are listed below.

=======================  ======================================================
Test                     Stimulus and checks
=======================  ======================================================
``mbist_jtag``           JTAG claims the lock and loads a five-element March
                         program (row and column stripes, both address
                         orders) into cluster 1 by ``REG_WR``, reads part of
                         it back and runs it on an SRAM of 32 x 4 words with a
                         stuck-at-0, a stuck-at-1, a coupling and a
                         transition fault. The ``MBIST_FAIL`` entries and the
                         ``COMPL`` (FAIL, count) are read from the completion
                         queue, then ``MBIST_STATUS``, ``MBIST_FAILS`` and
                         the first and last log entries by ``REG_RD``. A run
                         of 11 row bits must be refused with no bus activity.
                         Built-in March C- on a clean SRAM must end OK and
                         checkerboard on the defective SRAM at a latency of
                         3 as the model predicts.
``mbist_apb``            The same from APB on the last cluster, with the
                         whole program and all 8 log entries read back.
``long_mbist``           March C- on a 2,048-word SRAM (20,480 operations, 20
                         progress timeouts) on cluster 2, with a ``REG_RD``,
                         a refused ``MBIST_PROGRAM`` write and a second
                         ``MBIST_RUN`` queued behind it. The read must be
                         answered while the first run is on the bus, the
                         second run must stay pending until the first has
                         left the bus and must start after it, and the
                         cluster must never be fenced.
``scan_multi``           Scan runs on three clusters at once (chains of 7, 16
                         and 11 cells, 6, 5 and 4 patterns, chains ready 100,
                         70 and 85 percent of the cycles), in packets of 1 to
                         8 slices, interleaved. Three captured bits are
                         flipped in the second cluster. Every ``SCAN_RESULT``
                         is compared with the scoreboard, the capture counts
                         with the pattern counts, and ``SCAN_STATUS``,
                         ``SCAN_PATTERNS``, ``SCAN_FAILS`` and all
                         ``SCAN_LOG`` words are read. ``SCAN_DATA`` outside a
                         run and a set-up of no patterns must each be
                         answered ERROR. With the chains of cluster 2 held
                         not ready, the set-up and four ``SCAN_DATA`` packets
                         are injected, the fifth must stay pending and the
                         cluster must show no SCAN credit, and the run then
                         completes once the chains are ready.
``scan_jtag``            JTAG claims the lock, and every register access and
                         packet of the test goes through its ``FABRIC``
                         register, with no APB access. Scan runs on three
                         clusters at once (chains of 5, 9 and 6 cells, 3, 4
                         and 2 patterns, chains ready 100, 70 and 85 percent
                         of the cycles) are sent and checked as in
                         ``scan_multi``, with three captured bits flipped in
                         the second cluster. ``SCAN_STATUS``,
                         ``SCAN_PATTERNS``, ``SCAN_FAILS`` and the
                         ``SCAN_LOG`` entries in use plus the first empty one
                         are read, and ``SCAN_DATA`` outside a run must be
                         answered ERROR. The credit stall of ``scan_multi``
                         is repeated on cluster 2 in one-slice packets with
                         3 patterns and ``PROGRESS_TIMEOUT`` at 65,535,
                         because the scan timer runs from the first
                         unprocessed ``SCAN_DATA`` and the JTAG accesses of
                         the longer stall would outlast the timeout. The
                         test runs about 630,000 cycles (``make
                         test-team``), so its row in dv/tests.list sets
                         ``+WATCHDOG=1000000``.
``all_clusters``         Every cluster at once: scratch write and read,
                         ``NI_ID``, two malformed packets, two refused
                         addresses and ``NI_UNKNOWN``, a March C- run of
                         5,120 operations (defects in even clusters) and a
                         scan run. The MBIST runs must overlap in time.
``lock_break_staging``   JTAG stages half of a ``REG_WR``, APB breaks the lock
                         and writes ``NI_SCRATCH`` by its own packet. JTAG's
                         later staging writes and its commit must be DENIED,
                         its staging read zero, its ``INJ_STATUS`` show the
                         error and interrupt bit 3 be set, and the cluster
                         must hold APB's value. JTAG then takes the lock back
                         and commits after writing only the head's upper
                         word, which must arrive as a write to ``NI_ID``
                         (ERROR) and leave ``NI_SCRATCH`` unchanged.
``commit_refusals``      Commits of length 0, length 10, a CTRL packet of 3
                         flits, destinations that are not clusters and a
                         commit while a packet is pending must inject
                         nothing and set interrupt bit 3.
``reset_fabric``         ``rst_ni`` is asserted for 16 cycles while a 10,240-
                         operation MBIST run, six scan packets on slow chains
                         and a fresh commit are in flight. An APB read whose
                         setup phase is in the first cycle after ``rst_ni``
                         rises must complete. Queue, lock, timeout, credits
                         and reservations must be at their reset values, and
                         new register, MBIST and scan traffic must pass with
                         no answer left over from before the reset.
``reset_tap``            ``trst_ni`` is asserted right after the Update-DR of
                         a JTAG ``CQ_POP``, which must pop exactly one entry,
                         in Shift-DR of a commit, which must launch nothing
                         and leave the staging intact, and right after the
                         Update-DR of a commit, which must inject the packet
                         exactly once. The first JTAG access after each TAP
                         reset is a read retried while the TAP answers BUSY.
``random_init``          The design starts from random flop values (run with
                         ``+RANDOM_INIT`` and the simulator's random start
                         option), then reset. Every cluster's registers must
                         read their reset values, followed by scratch,
                         MBIST and scan traffic.
``large_smoke``          Large build only: ``BUILD``, ``NI_ID``, scratch,
                         March C- on SRAM 63 and a scan run with one fault,
                         all to cluster 15.
``malformed_mbist``      APB sends the last cluster a ``MBIST_RUN`` of 2
                         flits with valid run fields. It must be answered
                         ``COMPL`` ERROR with unit REGS and its tag, start no
                         run and raise ``NI_UNKNOWN`` to 1. Twice the
                         progress timeout later, ``CL_STATUS`` must show no
                         unit outstanding and all credits home,
                         ``SCHED_STATUS`` must read zero and ``CL_CTRL`` must
                         read ACTIVE with no cause and no expired timer. A
                         ``MBIST_RUN`` of 1 flit (March C- on a clean SRAM of
                         16 words) must then be injected within 30,000
                         cycles and answered as the March model predicts,
                         and the same register checks follow.
``malformed_lrc``        The same with an ``LRC_CMD`` of 2 flits (op CLEAR),
                         followed by a 1-flit ``LRC_CMD`` CLEAR that must be
                         answered OK with unit LRC.
``malformed_cmd``        Both of the above in turn to one cluster, with
                         ``NI_UNKNOWN`` reaching 2.
``malformed_jtag``       ``malformed_mbist`` from JTAG on cluster 1.
``malformed_fenced``     APB fences cluster 1 by ``CL_CTRL`` and waits for
                         FENCED. A ``MBIST_RUN`` and an ``LRC_CMD`` of 2
                         flits must each be answered ``COMPL`` FENCED with
                         unit REGS, with the register checks above and the
                         host cause alone in ``CL_CTRL``. After a release
                         the cluster must be ACTIVE, ``NI_UNKNOWN`` must
                         read 2, and a 1-flit ``MBIST_RUN`` and ``LRC_CMD``
                         must be answered normally.
``test_mode``            Run with ``+TEST_MODE``, which holds ``test_mode_i``
                         high from power-up through the fabric reset. ``ID``,
                         ``BUILD`` and ``SCRATCH`` are read and written from
                         both hosts, JTAG reads ``NI_ID`` of the last cluster
                         by a packet, and APB writes and reads its
                         ``NI_SCRATCH`` and runs March C- on it. Every
                         assertion of the design stays enabled.
``test_mode_tap_pulse``  Run with ``+TEST_MODE`` and TCK at 50 MHz. A short
                         fabric reset meets a JTAG access. ``rst_ni`` falls
                         0.7 ns after the first ``clk_i`` edge that follows
                         the Update-DR edge and rises one or two ``clk_i``
                         periods later, 0.7 ns or 2.1 ns after an edge, so no
                         rising TCK edge lies inside the pulse. A ``LOCK``
                         claim (pulses of one and two periods, and one period
                         with the later release) and a ``BUILD`` read (one
                         and two periods) must each end ABORTED with the lock
                         free, or run as shifted, that is a granted claim or
                         the ``BUILD`` value. A claim hit by a pulse of one
                         period after its launch edge, at the first and at
                         the fourth ``clk_i`` edge, must end ABORTED with the
                         lock free. The status is taken by one FABRIC scan
                         after 12 TCK cycles in Run-Test/Idle and must not
                         be BUSY, and APB reads ``LOCK``. After each case
                         JTAG claims the lock, writes ``SCRATCH`` for APB to
                         read back, reads ``BUILD`` and releases the lock.
                         The test ends with a JTAG write and read of the
                         last cluster's ``NI_SCRATCH``.
``test_mode_tap_cut``    Run with ``+TEST_MODE`` and TCK at 50 MHz. A
                         ``LOCK`` claim and a ``BUILD`` read are each met by
                         a fabric reset pulse of one and of two ``clk_i``
                         periods, which falls 0.7 ns after each ``clk_i``
                         edge of the 62 ns that follow the Update-DR edge
                         (92 cases). The pulse rises 0.7 ns to 2.1 ns after a
                         ``clk_i`` edge, at a random offset that is moved
                         where needed to lie at least 1 ns from every rising
                         TCK edge. A placement past the 62 ns, or with no
                         such offset, gets no pulse. The phase of ``clk_i``
                         to TCK changes from case to case. An access whose
                         pulse falls before the second rising TCK edge after
                         the launch edge must end ABORTED with the lock free.
                         A later pulse may find the answer already taken, so
                         OK with a free lock is also accepted there, and an
                         access without a pulse must run as shifted. The
                         status is taken by one FABRIC scan after 12 TCK
                         cycles in Run-Test/Idle and must not be BUSY, APB
                         reads ``LOCK``, and JTAG then claims and releases
                         the lock or reads ``BUILD``. The log gives every
                         placement and the number of pulses in each region.
                         The test ends as ``test_mode_tap_pulse`` does.
=======================  ======================================================

The test list runs ``malformed_cmd`` and ``test_mode`` in the large build
as well (``path_malformed_large`` and ``path_test_mode_large``). A
command that is still pending after 30,000 cycles ends its test, because the
host can then inject nothing else.

5. Running
==========

``make test-team ONLY=path_`` runs the tests in the team's simulator and
``make test-verilator ONLY=path_`` in Verilator. The runner builds the
testbench once for each build and keeps its Verilator options, which the
Verification Plan (section 2.1) describes. The commands of the team's
simulator are kept with the other tool commands in tools/.

6. Results
==========

The tests were last run by ``make test``, at the seeds of dv/tests.list, on
the design with the allocator, the BIRA and the LRC wired in. ``scan_jtag``
was added later and run by ``make test-team`` and ``make test-verilator``.
It shares the credit-stall task with ``scan_multi``, which now takes the
host and the run's sizes as arguments, so ``scan_multi`` was run again in
the team's simulator. Its Verilator result is from before that change. The
results are listed below.

=======================  =====  ==========  ==========
Test                     Build  Team sim    Verilator
=======================  =====  ==========  ==========
``mbist_jtag``           small  pass        pass
``mbist_apb``            small  pass        pass
``long_mbist``           small  pass        pass
``scan_multi``           small  pass        pass
``scan_jtag``            small  pass        pass
``all_clusters``         small  pass        pass
``lock_break_staging``   small  pass        pass
``commit_refusals``      small  pass        pass
``reset_fabric``         small  pass        pass
``reset_tap``            small  pass        pass
``random_init``          small  pass        pass
``large_smoke``          large  pass        pass
=======================  =====  ==========  ==========

``scan_jtag`` ran 632,169 cycles with 597 JTAG accesses and no APB access
in both simulators. That took 84 s of wall time and 193 s of processor
time in the team's simulator (``make test-team``), and 510 s and 497 s in
Verilator (``make test-verilator``), far longer than the other path tests,
because every access crosses the TAP at the JTAG clock. To keep CI within
its time on 2 cores, ``make test`` runs it in the team's simulator alone,
and ``make test-full`` runs it in Verilator as well (Verification Plan,
section 2.2).

The malformed command and test mode tests were added later and run through
the test runner in both simulators at the seeds of dv/tests.list, with the
results below and the cycles of the team's simulator. The large-build test
mode test ran in Verilator with ``make test-verilator`` on the current
RTL. On the design before its reset assertion excluded test mode it failed
on that assertion alone.

============================  =====  =======  ==========  ==========
Test                          Build  Cycles   Team sim    Verilator
============================  =====  =======  ==========  ==========
``path_malformed_mbist``      small  5,200    pass        pass
``path_malformed_lrc``        small  4,518    pass        pass
``path_malformed_jtag``       small  45,450   pass        pass
``path_malformed_fenced``     small  7,072    pass        pass
``path_malformed_large``      large  18,306   pass        pass
``path_test_mode``            small  15,464   pass        pass
``path_test_mode_large``      large  15,712   pass        pass
``path_test_mode_tap_pulse``  small  114,248  pass        pass
``path_test_mode_tap_cut``    small  251,256  pass        pass
============================  =====  =======  ==========  ==========

``path_test_mode_tap_cut`` places 87 pulses in its 92 cases, and every one
ends ABORTED with the lock free and no assertion failing. Three placements
lie past the window and two have no legal release.

The fuse macro never answers in this group, so the allocator's boot read
does not end, no LRC finishes its boot and no spare request is made. The
repair path is tested by the ``repair`` group (Test, Repair and Reboot Test
Plan).
