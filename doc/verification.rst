=================================
Haworth-PSN Verification Plan
=================================

1. Approach
===========

The block has one transaction-level reference model, the package
``hw_ref_pkg`` in dv/ref. It holds the scan scoreboard, an independent March
engine over its own SRAM model, the hub register and lock model, and the
scheduler's path model (packets, credits, reservations and expected
completion-queue entries), the allocator's accounting, an exhaustive repair
solver, the job models of the pattern DMA (descriptors, packets, status
words and log records), and the scheduler's slot grid model (turns of the
weighted round robin, idle slot runs and the payload of each slot). The router testbench keeps its own delivery
scoreboard. The model and the tests were written from the Interface
Specification and the unit documents' port tables, without reading the RTL
bodies. Where a test and the RTL disagreed, the specification decided which
one was fixed.

Every test is self-checking, runs on a fixed seed, carries a cycle watchdog
and ends with one line ``PASS <test>`` or ``FAIL <test>: <reason>``. The
runner (scripts/run_tests.py) passes a test only when the simulator exits 0,
the PASS line is there and no FAIL line is. Tests run with assertions on.
``make test`` runs each test once, in the simulator that its row of the test
list names (section 2.2). ``make test-team`` and ``make test-verilator`` run
every test in one simulator, and ``make test-full`` runs every test in both,
the 16 rows of the slot length sweep included. ``make test-verilator-top``
runs the top-level tests in Verilator alone.
A test with ``+RANDOM_INIT`` starts its device under test from random
register contents before reset.

2. Testbenches
==============

The testbenches and what each one drives are listed below. Their own
documents give the test plans and results.

====================  ========================  ===============================================
Testbench             Device under test         Document
====================  ========================  ===============================================
``tb_mesh``           2x2 and 4x4 mesh of       Router test plan
                      hw_rtr
``tb_rtr_harness``    proof harnesses of        Router document, formal section
                      hw_rtr
``tb_ni``             hw_ni, both modes         Tile unit test plan
``tb_scanhost``       hw_scanhost               Tile unit test plan
``tb_mbist``          hw_mbist                  Tile unit test plan
``tb_bira``           hw_bira                   Repair unit testbenches
``tb_lrc``            hw_lrc                    Repair unit testbenches
``tb_alloc``          hw_alloc                  Allocator unit testbench
``tb_top``            hw_top, in five groups:   Top-level access test plan (section 1)
                      host access, main path,   and the test plan of each group
                      test, repair and reboot,
                      test jobs through the
                      DMA, shares and fencing
``tb_pdma``           hw_pdma with the AXI      Pattern DMA unit testbench
                      memory model
``tb_gate``           hw_top (small build),     Synthesis and Timing, section 7
                      RTL or netlist, boot,
                      test, repair and reboot
====================  ========================  ===============================================

The test list, dv/tests.list, names each test with the simulator that runs
it in ``make test``, its processor time in that simulator, its testbench,
file lists, parameters, seed and plusargs.

2.1 Verilator builds
--------------------

Verilator builds each testbench once for each parameter set, into one binary
that runs all of its tests. It expands a task in place at every call, with
every task that the task calls, and compiles each process into one C++
function. The top-level testbench is written with this in mind. Each
host model (JTAG and APB) is driven from a process of its own, and so are the
checked register accesses and, in the path host, the injection and
completion-queue steps. A test calls them through short tasks that hand over
a request and wait for its end, which costs only delta cycles. Each test
runs in a fork branch of its own, which Verilator compiles as a separate
function. No function of a top-level testbench exceeds about 6,000 lines of
C++.

The runner keeps loops of more than 8 passes as loops and turns Verilator's
data-flow optimizer off. This halves the generated code of the large builds
and leaves run times unchanged. Each build is verilated on one core and
compiled on up to a quarter of the pool's cores (at least one, at most
four), so that several builds compile at once. The scheduling of builds and
runs is described in section 2.3. A build also holds an estimate of
its peak memory from its verilation to the end of its compile (10 GB for a
large hw_top build, 6 GB for a small one, 1.5 GB for the others), and waits
while the builds in progress hold more than 90% of the memory free at the
start, so that the two tb_top builds and the gate-level testbench's RTL
build do not exhaust the memory together. Every build
compiles the same Verilator runtime, about 20 s of processor time, so the
compiler runs through ccache where it is installed and the runtime is
compiled once for the whole pass. Each test runs on one core.

The top-level tests were first written as five testbenches (``tb_top``,
``tb_path``, ``tb_repair``, ``tb_job`` and ``tb_share``), which made nine
Verilator builds of hw_top. They are now the groups of the same names in
one testbench, ``tb_top`` (Host Access Path Top-Level Tests, section 1),
which makes one build of each size, and the figures below that name the
former testbenches were taken before the merge. The build times of the
former testbenches are listed below. Each build ran alone, with four
compile jobs, on a shared 8-core machine at a load average of about 3.5.

===========  =====  ==========  =======  =====
Testbench    Build  Verilation  Compile  Total
===========  =====  ==========  =======  =====
``tb_top``   small  18 s        27 s     46 s
``tb_top``   large  45 s        41 s     86 s
``tb_path``  small  21 s        39 s     60 s
``tb_path``  large  68 s        63 s     131 s
===========  =====  ==========  =======  =====

Every top-level build instantiates one harness (Host Access Path
Top-Level Tests, section 1.1), whose cluster models hold a cell array for
every SRAM. The cells are a class, so the large build compiles one copy of
their code for all 1,024 SRAMs, and each cluster has one process for its
test bus and repair chain. Verilator's own report gives the figures below
for the large build of ``tb_path``, each verilated once beside other work on
the machine, before and after the harness, which took the build from 10 to 64
SRAM models per cluster.

==========================  =================  ==========
Build                       Verilation (CPU)   C++ output
==========================  =================  ==========
Before, 10 SRAMs modelled   131 s              132 MB
With the harness            100 s              102 MB
==========================  =================  ==========

In the regression round with the harness, at a load average near 70, the
large builds of ``tb_path``, ``tb_repair`` and ``tb_top`` verilated in 115 s,
110 s and 107 s of processor time (25 to 27 minutes of wall time). Their
compilation did not finish in that round, so no compile time was measured.

The two builds of the merged testbench and, for comparison, the small
``tb_job`` build of the tree before the merge were measured by ``make
test-verilator ... JOBS=2 COVERAGE=0`` on the shared 8-core machine at a
load average of 12 to 28. With two jobs the runner compiles on one core.
The figures are listed below.

=========================  ==========  ============  ============  =========  =============
Build                      Verilation  Verilation    Compile,      C++        Verilator
                           (CPU)       and compile   wall          output     memory
                                       (CPU)
=========================  ==========  ============  ============  =========  =============
``tb_job`` small, before   92 s        367 s         405 s         43 MB      1.3 GB
``tb_top`` small           118 s       577 s         622 s         60 MB      5.7 GB
``tb_top`` large           232 s       975 s         1,044 s       135 MB     9.3 GB
=========================  ==========  ============  ============  =========  =============

The nine builds before the merge were four small ones of about 370 s of
processor time each, by the ``tb_job`` figure, and five large ones of 498 s
to 828 s each with coverage (section 6.6), about 5,000 s in all. The two
builds of the merged testbench take about 1,550 s without coverage, so a
Verilator pass saves roughly 3,000 s of processor time, about 25 minutes
on 2 cores. The large build was not measured with coverage. The team's
simulator compiles hw_top 4 times instead of 12 (each size with and without
a random start), which saves only seconds. In the team's simulator,
``share_deficit_cap`` took 24 s to 27 s from a compiled build against 8 s
to 9.5 s before the merge, ``repair_boot_small`` 17.6 s against 14.0 s,
and ``top_regs`` 12 s in both (one run each, on the same machine). A second
pair of runs gave, in processor time, ``repair_boot_small`` 13.5 s against
11.7 s, ``job_regs`` 6.7 s against 5.1 s and ``share_deficit_cap`` about the
same, so runs got slower by an amount these runs do not settle (Known
Issues, section 4).

After the merge, ``make test-team
ONLY='^(top_|path_|repair_|job_|share_|fence_|pace_)' JOBS=3`` passed the
95 top-level tests that it runs outside ``make test-full`` in 6,202 s of
processor time (2,341 s of wall time), and ``share_fair`` passed in the
team's simulator with ``FULL=--full``. Five tests that the same ``ONLY``
selects joined the list after that run and were not part of it:
``job_irq_alloc``, ``job_irq_alloc_large``, ``job_irq_alloc_short``,
``pace_ready_phase`` and ``top_gate_flow``.

Later, ``make test-verilator
ONLY='^(top_|path_|repair_|job_|share_|fence_|pace_)' JOBS=3 COVERAGE=0
FULL=--full`` ran all 123 tests that this selects, the sweep rows included,
at a load average of 3 to 17. 122 passed. ``repair_wait_bound`` failed
because its check of the chain-loaded bit took an x to mean "any", which
Verilator turns into a value of its own. With the check given an explicit
flag, it passed in both simulators, as did the four other tests that call
that check. The pass took 2,154 s of processor time for its three builds
(tb_top large 1,229 s, tb_top small 703 s, tb_gate 222 s) and 17,512 s for
its 123 runs, 7,234 s of wall time. The longest runs were ``share_polled``
(799 s), ``share_isolation_s12`` (771 s) and ``repair_boot_large`` (703 s).

The run time of the CI script is given in section 6.6.

2.1.1 Hierarchical tile build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilating hw_tile once, as a hierarchical block that every tile instance of
a build runs, was built and measured, and it is not kept. Each build of
hw_top is flat, because the block cut the build time by less than it added
to the run time.

The block was made to work with Verilator 5.052 in both tb_top builds and
tb_gate, with coverage on. That took the changes listed below.

* A block with a parameter (Srams) is replaced by its model only when
  ``--hierarchical-params-file`` names a file, an option that Verilator's
  help marks as internal. Without it the tiles were silently built flat.
* The C++ files of a hierarchical build are not grouped into larger units
  as those of a flat build are. The small build compiled in 985 s instead of
  384 s until ``--output-groups`` asked for one group a compile core.
* Each block frees its coverage counters in its final block, and the main
  that ``--main`` writes saves the data after the final blocks, so the
  tile's points read billions of hits. A main of the testbench's own had to
  save the data first.
* Verilator refuses a reference into a block, and a block holds its own copy
  of every package, so a write to a package variable by a probe bound inside
  the tile was not seen by the testbench. The probes had to hand their
  samples to a DPI-C store, and the tile probe had to take over the reads and
  forces of the repair cache's handshakes that ``tb_top`` makes by
  hierarchical reference. A hold then took effect up to two cycles later
  than the force does.
* The coverage script had to map the block's numbered module name (such as
  hw_tile_5) back to hw_tile.

The builds were measured one at a time with coverage, ccache off, at a load
average of 1 to 19 (about 15% of spread). The figures are listed below.

=============  ==========  =======  =====  ==================  ============
Build          Verilation  Compile  Total  C++ from Verilator  Peak memory
=============  ==========  =======  =====  ==================  ============
Small, flat    89 s        358 s    447 s  68.8 MB             6.9 GB
Small, block   83 s        355 s    438 s  54.6 MB             6.8 GB
Large, flat    190 s       548 s    738 s  149.1 MB            11.0 GB
Large, block   143 s       453 s    596 s  80.1 MB             10.6 GB
=============  ==========  =======  =====  ==================  ============

The testbench, the harness and the hub stay in the top model, which still
needed 10.8 GB to verilate in the large build, so the tiles were not the
bulk of the code. Fifteen top-level tests of both sizes passed in both kinds
of build and took 1,149 s of processor time flat against 1,288 s with the
block (``repair_boot_large`` 443 s against 482 s, ``path_mbist_jtag`` 171 s
against 195 s). Their coverage had the same points, 933 line points hit in
both and 1,488 against 1,489 branch points. The cause of the slower runs was
not found. At the run times of section 6.6 the extra run time is several
times what the builds save, so the block was taken out again.

2.2 Team simulator runs
-----------------------

The team's simulator compiles each build (testbench, parameter set and
random or reset start) once. The shortest test of a build compiles it into
the build's cache folder, and its other tests start from that cache when the
first has ended. Each test keeps its own seed, plusargs and start state.
Each run has the cores divided by ``JOBS`` as its threads, so that a 2-core
machine runs 2 tests of one thread each. tools/README.rst gives the options
and the runs that chose them.

2.3 Simulator of each test
--------------------------

In ``make test`` each test runs once, in the simulator of its row, and the
line and branch coverage and the cover points come from its Verilator runs
(section 6). The choice follows from the run times below, measured by
``make test-team JOBS=8 FULL=--full`` over the whole list and by ``make
test-verilator`` with coverage over every test but those of the large
tb_top build and tb_gate, one run each on the shared 8-core machine at a
load average of 15 to 30. The processor times are listed below.

=============================================  ==================  ===================
Tests                                          Team's simulator    Verilator, coverage
=============================================  ==================  ===================
tb_top, large build (39 tests)                 4,492 s             not run
tb_top, small build (68 tests)                 771 s               1,556 s
Unit testbenches (149 tests)                   210 s               98 s
Verilator builds, unit testbenches (14)        none                1,756 s
Verilator build, tb_top small                  none                587 s
=============================================  ==================  ===================

A unit test takes well under a second in the team's simulator, and a unit
testbench's Verilator build takes 42 s to 375 s of processor time, so only
the unit testbenches that coverage needs run in Verilator. The per-test data
of the Verilator run above were merged for sets of builds with
``scripts/coverage.py --data``, which gave the figures listed below. The
small tb_top build alone leaves seven cover points unhit, which tb_alloc,
tb_bira and tb_ni reach.

=================================================  =======  ========  ====================
Verilator set                                      Lines    Branches  Cover points not hit
=================================================  =======  ========  ====================
Every unit testbench and the small tb_top build    99.1%    98.5%     none
The small tb_top build alone                       98.0%    97.5%     7
The set of ``make test``                           98.7%    98.3%     none
=================================================  =======  ========  ====================

The set of ``make test`` is listed below.

* The small build of ``tb_top`` (62 tests), with ``tb_bira``, ``tb_ni`` in
  cluster mode and the small builds of ``tb_alloc`` and ``tb_lrc``.
* Five small-build top-level tests that took two to three times as long in
  Verilator, and whose data left the figures above unchanged to 0.1% and
  every cover point hit when taken out, run in the team's simulator: ``path_mbist_jtag``, ``repair_boot_small``, ``top_random``,
  ``repair_fuse_regs`` and ``path_reset_tap``. So does ``path_scan_jtag``,
  which runs over 600,000 cycles of JTAG accesses (370 s in Verilator
  against 84 s).
* The large build of ``tb_top``, ``tb_gate`` and the other unit tests run
  in the team's simulator. The long measurements of the large build run
  there two to three times faster than in Verilator with coverage (section
  6.6), and the set above meets the coverage targets without the large
  Verilator build (about 1,300 s of processor time with coverage).

The long measurements, all in the team's simulator in ``make test``, are
listed below.

===============================  ====================================================
Test                             Measurement
===============================  ====================================================
``share_fair``                   Shares of 8 clusters over 200,000 cycles
``share_isolation``              Shares over 100,000 cycles before and after a fence
``share_weights``                Shares over 100,000 cycles after the weights change
``share_polled``                 ``share_isolation`` with a register read of cluster
                                 0 every 200 cycles
``share_isolation_mid_turn``     ``share_isolation`` with a host fence after the
                                 second packet of a turn, windows of 50,000 cycles
``share_slow``                   Slots and held slots of 8 clusters over 200,000
                                 cycles, one of them credit-bound at weight 4
``share_slow_fence``             Rates over 200,000 cycles after the fence of the
                                 credit-bound cluster
``repair_latency_large``         Answer times of 128 spare requests, every cluster
                                 requesting, staggered starts
``repair_answer_burst_large``    Answer times of 64 spare requests sent back to back
                                 by all 16 caches at once
===============================  ====================================================

The 16 rows of the slot length sweep (``share_fair``, ``share_isolation``,
``share_weights`` and ``share_polled`` at slot lengths of 9 to 12, named
``share_fair_s9`` to ``share_polled_s12``) give the figures from which the
reset slot length was chosen. Their rows are marked ``full``, so only
``make test-full`` runs them. The simulator and time of every row are
listed in section 8.

2.4 Scheduling
--------------

One pool of ``JOBS`` cores serves the Verilator builds and the runs of both
simulators. Each step waits for a free core, and among the waiting steps
that fit the one of highest rank starts first. A run's rank is the time of
its row. A Verilator build's rank is an estimate of its own processor time
(1,300 s for the large tb_top build, 760 s for the small one, 500 s for the
4x4 tb_mesh build, 200 s for tb_gate and 130 s for the others) plus its
longest run, and the first run of a build of the team's simulator adds the
longest run of its build to its own time. The longest chains of work
therefore start first, and the pass does not end with one long run alone.

3. Corner cases of the requirements
===================================

The requirements name five corner cases. Their coverage is given below.

=================================================  ====================================================
Corner case                                        Test or state
=================================================  ====================================================
Two lookaheads for one output in one cycle while   ``rtr_la_conflict_2x2`` and ``rtr_la_conflict_4x4``
a buffered flit waits                              (86 such cases in each, router test plan, section 6)
A cluster powered off while its body flits hold    ``fence_power_vc`` (top level, large build),
a VC                                               ``tile_ni_fence_midpacket`` and ``tile_ni``
A retry crossing its own late grant                ``repair_retry_cross`` (top level), ``lrc_retry_cross``,
                                                   ``alloc_retry_cross`` and the mailbox model
                                                   (``make model``)
The shared pool exhausted while every cluster      ``alloc_pool_exhausted``, ``alloc_pool_exhausted_large``
still has quota left                               and the mailbox model (``make model``)
JTAG and APB claiming the fabric together          ``top_race``
=================================================  ====================================================

4. Mutation testing
===================

Thirty one-line RTL faults are shared among the units as listed below. A
unit's rows are drawn by ``scripts/mutants.py draw`` (shuf over the unit's
lines, half of them control lines, each fault taken from a fixed list of
operators) and committed to dv/mutants.tsv before they are first run. Each
row is applied to a copy of the tree and run against its test by
``make mutants``, which fails on any survivor that is not proved equal. The
copy links to every source but the changed file, and only the row's test is
built and run in it, in the team's simulator. The rows run ``JOBS`` at a
time, one thread each. A
row is killed only by a failed check, an assertion or the cycle watchdog. A
build error or a time-out is no kill.

============  =====  =====  ==========================================
Unit          Share  Drawn  Result (``make mutants``)
============  =====  =====  ==========================================
hw_access     3      3      3 killed
hw_ni         4      6      6 killed
hw_scanhost   3      3      3 killed
hw_mbist      3      3      3 killed
hw_rtr        5      9      6 killed, 3 removed (rows 16 to 18, lines gone)
hw_sched      3      7      6 killed, 1 removed (row 19, line gone)
hw_bira       3      3      3 killed
hw_lrc        2      4      4 killed
hw_alloc      3      5      4 killed, 1 removed (row 29, did not build)
hw_pdma       1      1      1 killed
============  =====  =====  ==========================================

Rows 38 to 43 were drawn for the parts added with the slot grid and the
report credits: two for the controller NI's SCAN packet buffers
(hw_ni_scan_buf), two for the streamer's CTRL lane, one for the report
entries of the completion queue and one for the chain hold of the cache.
The slot grid removed the line of scheduler row 19, so that row left the
table. ``make mutants MUTANTS_ONLY='^(ni|sched|lrc)$'`` killed all 15 rows of
those units, the new ones included, with the tests that the table names.

Row 44 was drawn for the scheduler's design logic with seed 120, in place of
row 41. It inverts the select of ``CQ_FIELDS`` in hw_sched_regs, so every
other address of the scheduler's window selects that register too and a read
of ``CQ_FIELDS`` itself is unmapped. ``job_fence_ending`` (1,680 cycles) is
the shortest test that reaches the window. It kills the row through
``RegsOneSelect_A`` and five failed checks, because ``CL_STATUS`` and
``CL_CTRL`` then read the ``CQ_FIELDS`` word, and the checks fail also with
the assertions left out (``HW_NO_ASSERT``). The row was first assigned to
``top_staging``, which killed it only through ``RegsOneSelect_A``. Its own
checks passed, because every register that it reads comes ahead of
``CQ_FIELDS`` in the read multiplexer. ``MUTANTS_ONLY`` is matched against
the unit name, so a row is run with the other rows of its unit. ``make
mutants MUTANTS_ONLY='^sched$' JOBS=2`` killed all 6 rows of hw_sched in
113 s, with the tests that the table names.

The lookahead pipeline replaced the lines of router rows 16 to 18, so they
left the table, row 17 (proved equal before) among them, and rows 32 to 34
and 37 were drawn for the router. Row 35 was drawn for the fuse commit and
row 36 for the cache's soft entries. Row 33 survived ``rtr_random_2x2`` and is
killed by ``rtr_fan_in_2x2``, and row 35 survived ``alloc_commit_grant`` and is
killed by ``alloc_marker_stuck``. The table names the killing tests. No row is
waived, and dv/mutants_equiv.tsv lists no row now.

Two rows were first assigned to the random register test, which did not
catch them. The lock test kills row 3 and the staging test kills row 1, and
the table names those tests. Row 25 of hw_lrc was first assigned to
``lrc_random``, which did not catch it, and ``lrc_regs`` kills it.

Row 29 of hw_alloc fell on the second line of an assertion and did not
build, so it left the table and row 30 was drawn in its place. Rows 23 and 24
of hw_bira change a function that only an assertion calls, and row 27 of
hw_alloc the consequent of an assertion. Row 34 of hw_rtr changes a credit
count that only an assertion reads, and row 41 of hw_sched changes the reset
value of ``ctrl_open_q`` in hw_sched_stream, a flag that only the streamer's
assertions read. They are killed by those assertions and test no design
logic. The draw skips every line of an assertion, but not a
signal that only assertions read.

5. Formal proofs and model checking
===================================

``make formal`` runs every task of every proof file under formal/ as a make
target of its own, so that make runs them in parallel (``JOBS`` at a time,
the processor count by default). A task passes only when SymbiYosys ends it
with status PASS. Each task is ended after ``FORMAL_TIMEOUT`` seconds (1,200
by default), which keeps the target within CI's time on 2 cores. A task that
fails, reaches its limit or stays undecided fails the target. The CI script
runs ``make formal`` after the mutants. ``make model`` runs outside CI.

The three inductions listed below do not decide within that limit. They are
left out of ``make formal``, which names them as not run, and ``make
formal-full`` runs them with a limit of 14,400 s (``FORMAL_FULL_TIMEOUT``).
Their bounded and smaller tasks stay in ``make formal``.

==========================  ===============================  =====================================
Task                        Reason                           Last result
==========================  ===============================  =====================================
``rtr_single`` task         k-induction of the router with   Undecided, stopped at the 3,000 s
``prove_full``              all 8 VCs                        limit (router document, section 10)
``rtr_ni`` task ``prove``   k-induction of the router's      Undecided, base case of 4 steps
                            link to the cluster NI           passed, stopped at the 3,000 s limit
``sched`` task ``answers``  k-induction of the scheduler's   Undecided, base case of 2 steps
                            answer queues (section 5.2)      passed, stopped at 1,200 s
==========================  ===============================  =====================================

Each harness is reset in its first cycle and is free at every port after
that, except for the rules of the port that are listed with it. Each
property that a harness proves also stands as a concurrent assertion in the
RTL, which runs in every simulation. Lemmas (names ending in ``_L``) are the
invariants that make the induction close. The property names below are
those of the harnesses.

5.1 Router and mailbox
----------------------

The router's proofs and the mailbox models (``make model``) are described
with their results in the router document (section 10) and the Mailbox
Protocol document. The router's proofs show credit conservation on every VC
of a link and no interleaving within a VC, by k-induction over 4 steps, on
three harnesses: one router between abstract neighbours, two routers joined
by a link, and a router with a cluster NI on its local port.

5.2 Scheduler
-------------

The harness (``formal/sched``) holds the whole hw_sched of the 2x1 mesh
(2 clusters), with the completion queue of 32 answer entries and 2 report
entries and the job event queue of 34 entries (16 answer entries and one
end entry for each cluster, in two banks). The RTL has
no parameter for these depths. Hosts, cluster messages, the DMA and the
power inputs are free. Two rules hold at the inbound port. A ``CREDIT`` of
a cluster returns no more SCAN credits than the cluster has uncredited SCAN
packets and no more CTRL credits than it has spent, because the NI returns
one credit for each packet that it took (Interface Specification, credits
of the cluster NI). The LRC of each cluster holds one report credit from
reset, spends it on an ``LRC_REPORT`` and gets it back on
``report_credit_o``. The harness takes the credit when the report is
decoded, which also covers its time in the mesh.

The tasks and their results are listed below.

===============  =========================================  ==================  ==========
Task             Properties                                 Result              Time
===============  =========================================  ==================  ==========
``budget``       The admitted sum never exceeds             proved, induction   29 s
                 ``POWER_BUDGET``, except after a write     over 3 steps
                 that lowered it and until the sum is
                 back within it. No admission takes the
                 sum over the budget.
``fence``        An ACTIVE cluster whose REGS, SCAN or      proved, induction   47 s
                 MBIST unit has had work outstanding for    over 3 steps
                 more than ``PROGRESS_TIMEOUT`` cycles
                 without a sign of progress is DRAINING
                 or FENCED (timeout unchanged for 3
                 cycles). A DRAINING cluster whose drain
                 has ended is FENCED in the next cycle.
``serve``        A class served by the round robin is the   proved, induction   26 s
                 one class of its position, and it is       over 2 steps
                 eligible.
``slot``         A head is offered only in the first cycle  proved, induction   25 s
                 of a slot and never in an idle slot, the   over 20 steps
                 slot length is legal, and ``SLOT_STATUS``
                 counts the slips. A held slot is placed
                 only while none waits, with no head in
                 the output register and within 4 cycles
                 of the next slot start (2 for the host
                 class), and that start takes it as an
                 idle slot.
``answers_bmc``  Completion queue: a matched answer         bounded, 10 cycles  2 min 40 s
                 always has room, queued plus reserved
                 answer entries at most 32, a report sent
                 with its credit is queued in its
                 cluster's report entry, and each
                 cluster's credit is at the LRC, in a
                 queued report or on its way back. Job
                 event queue: no overflow, each
                 cluster's answers plus reservations at
                 most 16. Every reserved
                 entry is held by a command or an
                 uncredited SCAN packet, end events one
                 a cluster.
``room``         Each cluster's answer allowance equals a   proved, induction   14 s
                 count kept by the rule of Interface        over 2 steps
                 Specification, section 10.3, and is at
                 most 128. A take is within its
                 allowance and its cluster's free
                 entries, and the count that the job
                 event queue reserves never exceeds that
                 cluster's free count. A packet that is
                 ready, with a SCAN credit and no host
                 SCAN packet uncredited, within its
                 allowance and its cluster's free
                 entries, is eligible and not held.
===============  =========================================  ==================  ==========

The constant of the fence property is 0. The quiet count is zero in the
cycle after a sign of progress (an answer, a heartbeat or a SCAN credit of
the unit), so with a timeout of ``T`` the cluster is DRAINING at the latest
``T + 2`` cycles after the cycle in which the last sign of progress was
decoded. It is FENCED in the cycle after its NI has returned every credit
and answered every command, which the NI of a fenced cluster does.

The answer properties do not close by induction within CI's time. Task
``answers`` states them with the lemmas that an induction needs and is left
out of ``make formal`` (section 5). To keep its step small it cuts the
round robin, the pacing and the streamer, whose outputs are then free, and
assumes the rule that ``serve`` proves. Its lemmas are listed below.

* The report entries and end events in the queues: a slot holds an entry
  when it lies between the read and the write pointer, and the slot of each
  cluster's report and end event is recorded when it is queued. Every
  marked entry and every end event belongs to the recorded slot of a cluster
  whose busy flag is set or whose end event is queued, and the queue counts
  follow from the flags.
* The SCAN window of each cluster, its credits, the outstanding commands and
  the pending host packets, and the age matrices of the job unit.
* The reservation of every command and window slot, as a count of its own
  equal to the entries it holds and the remainder it gave back in the cycle
  before. These counts are added up to each cluster's share and to the
  totals of both queues in a tree of counts that adds two terms at a time.

Each counterexample to induction that a solver returned was removed. On
the completion queue side, each group was then checked alone with the other
lemmas assumed, which proves nothing by itself but shows where the time
goes. The queue contents and report credits closed in 77 s, the SCAN
windows in 30 s, the counts of single commands and slots in 46 s, the queue
totals with the properties in 39 s and each cluster's share against its
tree in 73 s. The nodes of the tree did not decide in yices, bitwuzla or
boolector within the 1 to 2 minutes that they were given, nor did one sum
of all eight counts within 4 minutes in yices and 2 minutes in z3. With
the gains and losses of the leaves cut free, the nodes alone still did not
decide within 10 minutes in yices (that task is not kept), so the sums
themselves are what the solvers fail on. The whole task was stopped after
20 minutes without an answer. ``answers_bmc``
therefore checks the properties and every lemma on the uncut unit from
reset to 10 cycles. The tenth cycle took the solver 73 s where the ninth
took 19 s, and an eleventh was stopped after 1.5 minutes. That bound fills
neither queue. Simulation checks the properties (``CqNoOverbook_A``,
``CqMatchedHasRoom_A``, ``CqReportHasRoom_A``, ``CqReportCredited_A``,
``CqCreditNotBusy_A``, ``JqNoOverflow_A``, ``JqNoOverbook_A``) in every
test.

5.3 Pattern DMA
---------------

The harnesses (``formal/pdma``) hold parts of the DMA with 2 clusters,
because the rings, the write side and the AXI channels make the whole DMA
too large for the solvers. The tasks are listed below.

=========  =================================================  ==================  ==========
Task       Properties                                         Result              Time
=========  =================================================  ==================  ==========
``reads``  hw_pdma_read: at most 16 reads between their AR    proved, induction   10 s
           handshake and their last beat, and the count that  over 3 steps
           the DMA reports is that number
``slots``  hw_pdma_read, hw_pdma_slots and hw_pdma_stage:     bounded, 11 cycles  8 min 20 s
           a slot is allocated only when free and named by
           no read, list or stage entry, it joins its list
           reading in the next cycle, and every completion,
           take and release finds its slot reading, ready
           or taken
``log``    hw_pdma_log: log records leave in the order of     proved, induction   26 s
           their sequence numbers, each once. Every failing   over 3 steps
           result takes the next number, and one that is not
           queued is counted as a drop (unless the count is
           saturated or cleared in that cycle).
=========  =================================================  ==================  ==========

The memory of ``reads`` answers with ID 0 and sends a beat only while a read
is outstanding, which is the AXI4 rule for a slave that answers in order.
The read count of the harness closes a burst at the beat that the DMA takes
as its last. The log records of ``log`` leave at the unit's port to the
write channel.

The ``slots`` harness joins the read unit, the slot lists and the staging
stage as hw_pdma does, with the memory rule of ``reads``. A ring that
discards gets no data read and no take in that cycle, a data take finds a
ready packet, and every take and every staged word finds room in the
stage's queues (``StageTakeRoom_A``, ``StageReadRoom_A`` and
``StageWriteRoom_A`` check the last rule in simulation). The harness states
the invariants that an induction needs (the Pattern DMA document, section
13): one holder for each reading or taken slot, and a place for each listed
slot, with distinct places, the links of ``next_q``, the list ends and the
pending reads in the order of their places. Induction over one step with
them was stopped after 10 minutes without an answer, at a load average of
30 to 50, and runs on copies of the packages with 8 slots were stopped after
1 to 8 minutes (these copies are not kept). The task is therefore bounded
at 11 cycles from reset. By the latencies of the read and the stage, that is
just enough for the first slot to be allocated, completed, taken and
released (not checked with a cover), so no slot is used twice within the
bound. The count form of the slot property
(``SlotsConserved_A``) is not in the harness, since the induction step with
the count of listed slots as an invariant did not finish either. Simulation
checks every assertion of hw_pdma_slots in every test.

5.4 Allocator
-------------

The allocator's proofs (``formal/alloc``, on 2 clusters and 4 records) are
all by k-induction. That no cluster whose setting was accepted is refused
inside its quota is proved over 4 steps (also with 8 records). That a record
is owned by at most one cluster, that the boot records and markers go out in
order and in number, and the answer properties (no second grant of a record
to a cache, an answer only for a request sent, and every repeat identical and
for a copy sent) are proved together over 3 steps. Their invariants tie each
cache's sequence number and copy counts to the table, the requests in S1 to
S3 and the answers in the RSP queue, and keep every record on its way to a
cache apart from the records the caches hold. Four cover statements show
that a grant, a refusal, a repeat for a copy sent after its answer and a
repeated grant for a copy that crossed it are reachable, by step 40 from
reset, and the ``cover`` task reaches a relocation at step 47 on 2 records.
The harness runs the fuse port at the shortest timing that the timing
register accepts, so the first grant is taken at step 37. The unit testbench
checks the answer properties at the mailbox ports with concurrent assertions
in both simulators. The allocator document gives the tasks and their times.

5.5 Controller NI SCAN buffers
------------------------------

The harness (``formal/ni``) holds hw_ni_scan_buf alone. The client stream,
the VC and credit inputs and the grant are free under two rules. A packet
has at most 9 flits, so the ninth flit taken is a tail, and the link grants
only a request. The harness counts the flits of the packet being handed
over, follows the buffer in turn and keeps the length of the packet last
written into each buffer. Its lemmas tie each buffer's state to these
counts. A filling buffer is the one in turn and holds no tail below its
fill, and a whole packet has its tail in its last entry only. The tasks are
listed below.

=========  =================================================  ==================  ==========
Task       Properties                                         Result              Time
=========  =================================================  ==================  ==========
``prove``  Each buffer's read index is below 9, is zero       proved, induction   13 s
           while its packet is not open, and is below the     over 2 steps
           length of the open packet
``cover``  A 9-flit packet sends its tail from the last       reached at steps    45 s
           entry, and two packets are open at once            19 and 7
=========  =================================================  ==================  ==========

In a bounded run to 26 cycles on a copy of the RTL whose tail no longer
clears the read index, ``ScanBufReadIdle_P`` failed at step 4. Without the
9-flit rule, the lemma on the fill count failed at step 11 of the same run
(these copies are not kept).
Both times were taken at a load average of about 30, and ``prove`` used
3 s of processor time.

5.6 TAP crossing
----------------

The status harness (``access_cdc.sby`` in ``formal/access``) holds
hw_access_cdc_tck with its reset synchronizer. In ``bmc`` and ``cover`` one
proof step is one TCK cycle. ``rst_ni`` is free after the first cycle, so the fabric reset can
fall and rise in any cycle, and it clears the TCK side's request level and
answer synchronizer in the cycle it falls. The loads, launches and command
are free. The clock side is replaced by free inputs under four rules: the
answer level rises only for a request seen high, falls only after the
request fell or in fabric reset, the answer changes only as its level rises,
and the answer is never BUSY. In place of hw_sync the harness reads a model
whose first stage may take a changing input one cycle early or late but
never goes back, so the abort and answer synchronizers resolve either way in
their metastable cycle. A launch is called clean when the request and answer
levels have been low for three cycles. A cycle counts as one of fabric reset
when ``rst_ni`` was low at any point of it, up to the first TCK edge after
its release. Its tasks are listed below.

==============  =================================================  ==================  ==========
Task            Properties                                         Result              Time
==============  =================================================  ==================  ==========
``bmc``         A status other than BUSY or ABORTED equals the     passed, bounded     7 s
                last answer of the clock side since the launch,    at 32 cycles
                BUSY and ABORTED carry zero data, a clean launch
                cut by the fabric reset reads other than BUSY
                from the fourth cycle after the fall, a result
                holds until the next launch, the TAP reads
                ABORTED for a raised request only when a fabric
                reset came after the launch, a clean launch
                from the sixth TCK edge after ``rst_ni`` rises
                raises its request, and the handshake
                assertions of hw_access_cdc_tck hold
``cover``       A cut access reads ABORTED at that bound, and an   reached at steps    2 s
                answer is reported across a fabric reset           8 and 9
``scan_bmc``    The properties of ``bmc`` in scan test mode        passed, bounded     19 s
                                                                   at 32 cycles
``scan_cover``  The covers of ``cover`` in scan test mode, a       reached at steps    6 s
                launch and a raised request, each cut by a         7 to 19
                reset pulse that holds no TCK edge, read
                ABORTED, and a request falls without its answer
                after such a pulse
==============  =================================================  ==================  ==========

The induction of the properties of ``bmc`` did not close, so the tasks are
bounded. The model takes the sampling of each flop in a cycle as one value,
so it does not show that only one flop of the ``trst_ni`` domain samples the
cleared signals. That rests on the RTL (hw_access document, section 4.2), and the
RTL of release 1.1, in which several flops sampled them, also passes the
harness.

The scan tasks set ``test_mode_i``, so ``rst_ni`` reaches the fabric-reset
flops of the TCK side directly. They run multi-clock with two proof steps
for each TCK cycle, one in each phase, and ``rst_ni`` is free in each step,
so a reset pulse can fall and rise between two TCK edges. Their synchronizer
model lets a bit resolve either way only when it changes in the low phase
before the sampling edge or in the high phase after it, and the clock
side's rules compare with the last edge of either polarity. The bounded
scan task runs on ABC's ``bmc3``, which decides it in seconds where the SMT
solvers took minutes.

With the abort bound lowered to three cycles, ``bmc`` failed at step 7 and
``scan_bmc`` at step 15, and with the launch bound lowered to three edges
both failed as well, so both bounds are tight. On the RTL in which the TCK
side took a fabric reset only through the abort synchronizer, ``bmc``
passed and ``scan_bmc`` failed at step 7. There ``rst_ni`` was released
close to a TCK edge, the synchronizer took the release late, and a launch
accepted at the next edge read ABORTED while its request was high.

Both harnesses state the handshake and field assertions of
hw_access_cdc_tck in immediate form, in one checker
(``hw_access_tck_check_fv``). It keeps each value as sampled at the last two
TCK edges and takes the check reset at the edge itself, as the disable
condition is. A rule that spans two edges is checked even when a reset pulse
falls between them. The field rules rest on the TAP loading the command one
edge ahead of the launch, so only the request harness checks them, and not at
a window edge, where the command bits are taken one by one. With the request
fall rule written without the reset mark, ``scan_bmc`` failed at step 15 of
the status harness and at step 31 of the request harness, and ``bmc``
passed. In both traces ``rst_ni`` fell after the TCK edge that sampled the
request high and rose before the next edge. The eight tasks ran two at a
time at a load average of about 12.

The request harness (``access_tap.sby``) holds hw_access_tap and
hw_access_cdc_tck with the same reset synchronizer, synchronizer model and
clock side rules. The TAP is driven through ``tms_i`` and ``tdi_i``, so a
launch carries the bits shifted in, and ``trst_ni`` is free after the first
cycle. A free input marks a window cycle, in which ``trst_ni`` falls within
the setup and hold time of the closing TCK edge. ``trst_ni`` is high in that
cycle and low in the next, and at that edge the crossing takes the load, the
launch and each command bit either as the TAP drives it or at its reset
value (zero), each bit on its own. Its tasks are listed below.

==============  =================================================  ==================  ==========
Task            Properties                                         Result              Time
==============  =================================================  ==================  ==========
``bmc``         The request rises only in the cycle after a        passed, bounded     18 s
                launch and with the fields of the command that     at 40 cycles
                the TAP drove in it, its fields hold while it
                is high, and the handshake and field assertions
                of hw_access_cdc_tck hold
``cover``       A window meets a launch and the request rises      reached at steps    3 s
                with a write or a nonzero address, and a window    15 and 14
                meets a launch and no request rises
``scan_bmc``    The properties of ``bmc`` in scan test mode, with  passed, bounded     24 s
                ``rst_ni`` and ``trst_ni`` free in each phase      at 40 cycles
``scan_cover``  The covers of ``cover`` in scan test mode, and a   reached at steps    8 s
                reset pulse that holds no TCK edge between the     27 to 29
                load and the launch leaves the request low
==============  =================================================  ==================  ==========

Run on the RTL in which the request register loaded on the launch edge, the
bounded task failed at step 15, where a write launched in a window cycle
lost its write bit and rose as a read of address 0. On the RTL in which the
TCK side took a fabric reset only through the abort synchronizer,
``scan_bmc`` failed at step 29: a fabric reset cleared the fields at the
load edge and the request rose at the launch edge as a read of address 0.
With ``rst_ni`` held high at every TCK edge, so that only pulses without an
edge remained, it failed at the same step with the pulse between the load
and launch edges. The model takes each
TAP output bit as one value at the edge. Transients of the TAP's decoded
outputs while its flops clear are not modeled. That they cannot raise a
launch rests on ``start`` being clear outside the DR column
(``TapStartInDrColumn_A``, hw_access document, section 4.2).

5.7 Run times
-------------

The wall times of the scheduler tasks above were taken from single runs of
each task as ``make formal`` starts it, one task at a time, on a shared
8-core machine at a load average of about 8.
``answers_bmc`` spent 1 min 42 s of its time in the solver. The DMA tasks
ran two at a time at a load average of about 30, and ``slots`` used 1 min
55 s of processor time. Each task
uses one core. In an earlier run at a load average of 30 or more,
``budget`` and ``fence`` took 303 s and 379 s, most of it in the
elaboration, which is why the tasks have a time limit of 30 minutes rather
than a few. The allocator document (formal section) and the router
document (section 10) give the times of their own tasks. The allocator's
five tasks took 5 min 11 s one after another, the longest being ``cover``
(2 min 39 s), and the eight router tasks 595 s. Run 8 at a time on a quiet
machine, the whole target is bound
by its longest task, and on 2 cores it needs about half of the summed task
times, about 15 minutes.

When the answer register and write permission of the scheduler's, the DMA's
and the allocator's register windows moved into ``hw_reg_answer``, each
window was synthesized with the new module, in both builds, and the
equivalence checker proved each netlist equal to the window's RTL from before
the move. The check left the registers free, took each power-up of the
netlist as one of the former RTL, and read an x of the former RTL, which its
``unique case`` statements give, as any value. A netlist of the scheduler's
window with the refusal dropped from the error decode was found unequal. The
job files of these checks are not kept.

6. Coverage
===========

6.1 Collection
--------------

Line, branch and cover-point coverage is gathered from the Verilator runs of
``make test``, the tests whose row names Verilator (section 2.3). Their builds carry ``--coverage-line`` and ``--coverage-user``
(``COVERAGE=0`` turns them off), and each test writes its own data file, so
the suite is not run a second time for coverage. The configuration file
dv/cover/cover.vlt turns coverage off in the testbenches, models and proof
harnesses, and dv/cover/cover.f binds the cover modules of section 6.4 into
every build. A bind whose target module is not in a build is ignored. The
runner records each test's data file with a digest of rtl/ and dv/ in a
manifest as the test ends.

``make coverage`` (scripts/coverage.py) reads the manifest and refuses to
report when a Verilator row of dv/tests.list left no data or left data from
another tree. With ``--all`` it counts every row instead, after ``make
test-verilator``. verilator_coverage merges the data of every test. The script keeps
the points of rtl/ files, adds up each point over its instances, parameter
sets and builds, takes out the exclusions of section 6.3, writes one data
file a unit, and reads every figure from verilator_coverage's summary of
those files. It
fails when lines or branches of the whole RTL are below 90%, when a cover
point was never hit, when an exclusion matches no point, and on missing or
stale data.

Verilator counts statements by block. A line point is one block of
statements: the body of a process, an arm of an if that has an else, or a
case item. A branch point is an arm of an if without an else (the missing
else is a point of its own) or of a conditional operator. A continuous
assignment without a conditional operator has no point, and the figures
therefore count blocks and arms, not source lines.

6.2 Reading the report
----------------------

``make coverage`` prints its report and leaves it in build/coverage/report.txt.
The report lists, for each unit and in total, the line and branch points hit
and their number, then each exclusion with the points that it took out, and
each cover point with its hits summed over every test and instance. It ends
with ``PASS coverage`` or one ``FAIL coverage`` line per failure.
build/coverage/annotate/ holds a copy of every RTL file with a point that was
never hit, in which each such point's line starts with ``%000000``. The
merged data of each unit stays in build/coverage/unit_*.dat, and
``verilator_coverage --annotate DIR build/coverage/unit_hw_rtr.dat`` shows the
holes of one unit.

The units are taken from the file names: rtl/hub/hw_access*, hw_sched*,
hw_pdma* and hw_alloc*, rtl/ni/, rtl/rtr/, and rtl/tile/hw_scanhost*,
hw_mbist*, hw_bira* and hw_lrc*. The common pieces are rtl/common/ and the
packages of rtl/pkg/, and the top glue is rtl/top/ (hw_top, hw_hub and
hw_tile).

6.3 Exclusions
--------------

Every point left out of the figures is listed with its reason in
dv/cover/exclusions.tsv, one row a group of points. A row names the file,
the kind of point (line, branch or both) and a text that the point's first
line holds, so a row follows its code when lines move and fails the run when
the code is gone. No point is excluded that a test can reach. The rows are summarised below.

===================================  ====  ==============================================
File                                 Kind  Points and reason
===================================  ====  ==============================================
``rtl/hub/hw_access_cdc_clk.sv``     both  Stale-request filter of the TAP crossing
                                           (the arm that answers ABORTED). Both sides
                                           share the fabric reset, and the TCK side
                                           clears its request before the clock side
                                           leaves reset, so no request is ever seen high
                                           before it was seen low. The branch stays as a
                                           guard.
``rtl/hub/hw_access_cdc_clk.sv``,    line  The default arm of each state machine's case
``hw_access_tap.sv``,                      statement. Each state register is reset and
``hw_alloc_fuse.sv``,                      loaded only with listed states, so the arm
``hw_alloc_settings.sv``,                  cannot be reached. One row a file.
``hw_pdma_ring.sv``,
``hw_sched_fence.sv``,
``rtl/tile/hw_bira.sv``,
``hw_lrc_chain.sv``,
``hw_lrc_regs.sv``, ``hw_mbist.sv``
===================================  ====  ==============================================

The default arms of decoders are not excluded. A decoder's default is
reached by an unmapped address or a malformed field, which a test can send.
The router's VC states are set by if statements with no case statement, so
they have no default arm.

6.4 Cover points
----------------

The cover points of the test plans are SVA cover properties in bind modules
under dv/cover, one file a unit, bound to RTL modules so that no RTL file
changes. They read ports and the long-lived state that a port carries, not
internal names. The router's points read hw_rtr's link ports alone and
compute each head's output from its destination with the XY rule, so they
hold for any pipeline behind those ports. The cover properties of the RTL
(hw_bira) are reported with them. The report gives each point's hits summed
over every test and instance, and section 6.5 says which were hit.

The cover points are listed below.

=============  ===================================  ================================================
Unit           Cover point                          Event
=============  ===================================  ================================================
hw_access      ``AccessClaimTogether_C``            JTAG and APB write a lock claim in one cycle
                                                    while the lock is free
hw_access      ``AccessBreakJtagLock_C``            APB writes a break while JTAG holds the lock
hw_access      ``AccessWriteWithoutLock_C``         JTAG writes a register while APB holds the lock
hw_sched       ``SchedFenceNoJob_C``,               A fence starts in each state of the cluster's
               ``SchedFenceJobReady_C``,            job (none, ready, admitted, ending)
               ``SchedFenceJobAdmitted_C``,
               ``SchedFenceJobEnding_C``
hw_sched       ``SchedPowerFallActive_C``,          Power falls in each state of the fence (active,
               ``SchedPowerFallDraining_C``,        draining, fenced)
               ``SchedPowerFallFenced_C``
hw_sched       ``SchedHostFence_C``                 A host fences a running cluster
hw_pdma        ``PdmaReadError_C``                  An error answer on the AXI read data channel
hw_pdma        ``PdmaWriteError_C``                 An error answer on the AXI write response channel
hw_pdma        ``PdmaReadsFull_C``                  16 reads outstanding on the AXI port
hw_pdma        ``PdmaReadStalled_C``                A read address held back by the slave
hw_alloc       ``AllocPoolExhaustedQuotaLeft_C``    A pool refusal while every other cluster still
                                                    has quota left
hw_alloc       ``AllocRetryBehindOriginal_C``       A retry enters the pipeline within 2 cycles of
                                                    its original
hw_ni          ``NiFenceMidPacket_C``               A fence starts while an inbound CTRL or SCAN
                                                    packet's body flits are still to come
hw_ni          ``NiPowerOffMidPacket_C``            Power falls while such a packet holds a VC
hw_rtr         ``RtrTwoHeadsOneOutput_C``           Two heads for one output arrive in one cycle
hw_rtr         ``RtrVcReselectedAtCredit_C``        A head leaves on a VC within 3 cycles of the
                                                    credit that freed the VC
hw_scanhost    ``ScanAbortMidPacket_C``             An abort while a SCAN packet is half taken
hw_scanhost    ``ScanShiftStall_C``                 Shifting stops for want of data and goes on
                                                    before the capture
hw_mbist       ``MbistFailCaptured_C``              A failing word goes to the analyser
hw_mbist       ``MbistAbortMidRun_C``               An abort while a run drives the SRAM test bus
hw_mbist       ``MbistPowerFallMidRun_C``           Power falls in mid-run
hw_bira        ``BiraPowerFallBusy_C``,             Power falls, or the fence starts, during an
               ``BiraFenceBusy_C``                  analysis
hw_bira        ``BiraResultHeld_C``                 A result waits for the repair cache
hw_bira        ``BiraOfferTaken_C``,                The analyser's own cover properties (RTL)
               ``BiraOfferWithdrawn_C``,
               ``BiraWaitBusy_C``,
               ``BiraConflict_C``
hw_lrc         ``LrcRetryCrossesGrant_C``           A retry's original is granted after the retry
                                                    left, and the retry's answer follows
hw_lrc         ``LrcPowerFallMidShift_C``           Power falls in mid-shift of the repair chain
hw_lrc         ``LrcPowerUp_C``                     Power returns to the cluster
=============  ===================================  ================================================

6.5 Results
-----------

``make coverage`` ran in the CI script on 2 cores (section 6.6), over the 150
Verilator runs of ``make test`` on a clean clone. The figures after the
exclusions of section 6.3 are listed below.

=============  ==================  ==================
Unit           Line points         Branch points
=============  ==================  ==================
hw_access      100.0% (88/88)      100.0% (108/108)
hw_sched       98.3% (237/241)     95.8% (299/312)
hw_pdma        99.2% (131/132)     99.3% (286/288)
hw_alloc       100.0% (98/98)      99.5% (181/182)
hw_ni          98.6% (71/72)       98.1% (151/154)
hw_rtr         100.0% (53/53)      100.0% (86/86)
hw_scanhost    95.5% (42/44)       98.2% (110/112)
hw_mbist       94.0% (63/67)       97.4% (113/116)
hw_bira        100.0% (84/84)      100.0% (90/90)
hw_lrc         100.0% (131/131)    98.9% (174/176)
Common pieces  100.0% (15/15)      97.2% (35/36)
Top glue       100.0% (4/4)        100.0% (16/16)
Total          98.8% (1017/1029)   98.4% (1649/1676)
=============  ==================  ==================

The total and every unit are above the target of 90% in both kinds, and all
36 cover points were hit, so ``make coverage`` passed. The CI run before
``make test`` ran each test once, with 256 tests in Verilator, gave 99.6%
(993/997) and 98.8% (1598/1618). The points that the
present set misses are reached in the runs of the team's simulator, which
count no coverage, or in unit testbenches that ``make test`` runs there
(section 2.3). After ``make test-verilator``, ``python3
scripts/coverage.py --all`` counts every row.

6.6 Run time
------------

The CI script runs the stages below in order. It prints the wall and
processor time (user and system) of each stage and its own total at its
end, and a failed stage fails the script after every stage has run. The
runner ends ``make test`` with its ten slowest runs and builds, with their
processor time, and the total of each simulator. Jobs and threads follow
the processor count (``nproc``, which honours taskset).

=========================  ======================================================
Stage                      Work
=========================  ======================================================
``make lint``              Verilator and slang lint of both builds
``make test``              Every test but the 16 sweep rows, once, in the
                           simulator of its row, the Verilator builds with
                           coverage, in one pool of cores
``make coverage``          Figures and cover points from the Verilator runs
``make elab``              Synthesis lint of both builds
``make openocd``           The JTAG client against the TAP testbench
``make mutants``           Every row of dv/mutants.tsv against its test
``make formal``            Every proof task but the three of ``make formal-full``
=========================  ======================================================

The script was run on a clean clone of the tree before the scheduler's
per-cluster answer entries, with an empty HOME, restricted to 2 cores
(``taskset -c 0,1``), with no other simulation on those cores. The present
tree adds 9 tests (the ``share_room_slow`` rows, ``share_allow_wait_l1`` and
``path_test_mode_tap_cut``, about 12 minutes of processor time in their
first runs), and the script has not been run on it. On that earlier tree it passed
every stage in 3,046 s (50.8 minutes), within CI's
limit of 120 minutes on 2 cores. Its stages are listed below. The total
also holds the package installation at its start.

=========================  ============  ==============
Stage                      Wall time     Processor time
=========================  ============  ==============
``make lint``              27 s          26 s
``make test``              2,546 s       5,003 s
``make coverage``          3 s           3 s
``make elab``              1 s           1 s
``make openocd``           64 s          111 s
``make mutants``           122 s         238 s
``make formal``            283 s         556 s
Total                      3,046 s
=========================  ============  ==============

``make test`` passed all 296 tests. ``make mutants`` killed all 39 rows, and
every task of ``make formal`` passed, the three of ``make formal-full``
named as not run. ``make coverage`` counted 150 Verilator runs and gave
98.8% of lines (1,017 of 1,029) and 98.4% of branches (1,649 of 1,676),
with all 36 cover points hit.

The script was last run on all 8 cores on an earlier tree, which had 285
tests and the answer room claims, on a clean clone with an empty HOME and
nothing else running. It passed every stage in 942 s (15.7 minutes),
within the aim of half an hour. It was not run on 8 cores on the present
tree. Its stages are listed below.

=========================  ============  ==============
Stage                      Wall time     Processor time
=========================  ============  ==============
``make lint``              23 s          23 s
``make test``              619 s         4,894 s
``make coverage``          3 s           3 s
``make elab``              1 s           1 s
``make openocd``           33 s          112 s
``make mutants``           46 s          284 s
``make formal``            218 s         728 s
Total                      942 s         6,045 s
=========================  ============  ==============

Before this arrangement every test ran in both simulators except those that
section 2.3 lists, and the script took 3,969 s on 8 cores with no other
work (21,563 s of processor time, 14,672 s of it in a Verilator pass of 17
builds and 256 runs). Its 2-core time was not measured whole. The
test stages took 19,580 s of processor time in that run, against 5,184 s
for ``make test`` in the 8-core run above and 5,540 s on 2 cores. The large build of tb_top, which Verilator now builds
only in ``make test-full`` and ``make test-verilator``, took 1,277 s of
processor time with coverage in that run, and its long measurements ran
slower in Verilator with coverage than they run in the team's simulator
(``share_isolation`` 844 s against 291 s to 425 s, ``repair_boot_large``
806 s against 235 s to 281 s).

7. Not run yet
==============

``make test-full`` was not run whole on the tree of section 6.6. Its rows
were last run in both simulators as sections 2.1 and 2.3 describe.

The four ``job_answers_`` tests of the exact answer counts joined the list
after the runs of sections 2.3 and 6.6, so their data are not in the
coverage figures of section 6. They were run at the seeds of the list in
both simulators (Pattern DMA Test Job Test Plan, section 7), with every
other ``job_`` and ``pdma_`` test in the team's simulator.

8. Test list
============

The simulator that runs each test in ``make test`` and its processor time
there, in seconds, are listed below. The time is that of the runs of section
2.3, rounded, and the runner starts the longest work first by it. Rows marked
``make test-full only`` are the slot length sweep. The rows of
``path_test_mode_tap_pulse``, the ``share_room_fence`` rows and the
``share_allow`` rows were added after those runs, and their times are
estimates. The times of the ``share_room_slow`` rows are those of their
first runs in the team's simulator. The table is printed from dv/tests.list
by ``python3 scripts/run_tests.py --table``.

===============================  ====================  ==========
Test                             make test             Time (s)
===============================  ====================  ==========
``top_idcode``                   Verilator             2
``top_ir_walk``                  Verilator             11
``top_regs``                     Verilator             18
``top_lock``                     Verilator             16
``top_race``                     Verilator             12
``top_staging``                  Verilator             11
``top_irq``                      Verilator             3
``top_random``                   team's simulator      21
``top_fabric_reset``             Verilator             16
``top_tap_reset``                Verilator             18
``top_first_cycle``              Verilator             3
``top_random_init``              Verilator             4
``top_regs_large``               team's simulator      58
``top_random_large``             team's simulator      109
``top_random_init_large``        team's simulator      17
``top_gate_flow``                team's simulator      18
``tile_scanhost``                team's simulator      1
``tile_scanhost_init``           team's simulator      1
``tile_mbist``                   team's simulator      1
``tile_mbist_init``              team's simulator      1
``tile_ni``                      Verilator             1
``tile_ni_init``                 Verilator             1
``tile_ni_hub``                  team's simulator      1
``tile_scan_heartbeat``          team's simulator      1
``tile_mbist_heartbeat``         team's simulator      1
``tile_mbist_gate``              team's simulator      1
``tile_mbist_wait_edge``         team's simulator      1
``tile_ni_fence``                Verilator             1
``tile_ni_fence_midpacket``      Verilator             1
``rtr_random_2x2``               team's simulator      10
``rtr_reset_2x2``                team's simulator      2
``rtr_overtake_2x2``             team's simulator      1
``rtr_isolation_2x2``            team's simulator      2
``rtr_random_init_2x2``          team's simulator      2
``rtr_random_4x4``               team's simulator      23
``rtr_reset_4x4``                team's simulator      18
``rtr_overtake_4x4``             team's simulator      1
``rtr_isolation_4x4``            team's simulator      8
``rtr_random_init_4x4``          team's simulator      10
``rtr_measure_4x4``              team's simulator      2
``rtr_la_conflict_2x2``          team's simulator      2
``rtr_la_conflict_4x4``          team's simulator      4
``rtr_head_streams_2x2``         team's simulator      2
``rtr_head_streams_4x4``         team's simulator      2
``rtr_credit_reuse_2x2``         team's simulator      3
``rtr_credit_reuse_4x4``         team's simulator      10
``rtr_fan_in_2x2``               team's simulator      2
``rtr_fan_in_4x4``               team's simulator      4
``rtr_formal_harness``           team's simulator      6
``path_mbist_jtag``              team's simulator      51
``path_mbist_apb``               Verilator             5
``path_long_mbist``              Verilator             15
``path_scan_multi``              Verilator             8
``path_scan_jtag``               team's simulator      84
``path_all_clusters``            Verilator             8
``path_lock_break_staging``      Verilator             24
``path_commit_refusals``         Verilator             7
``path_reset_fabric``            Verilator             7
``path_reset_tap``               team's simulator      20
``path_random_init``             Verilator             2
``path_large_smoke``             team's simulator      17
``path_malformed_mbist``         Verilator             3
``path_malformed_lrc``           Verilator             2
``path_malformed_jtag``          team's simulator      6
``path_malformed_fenced``        Verilator             3
``path_malformed_large``         team's simulator      13
``path_test_mode``               Verilator             6
``path_test_mode_large``         team's simulator      17
``path_test_mode_tap_pulse``     team's simulator      20
``path_test_mode_tap_cut``       team's simulator      20
``alloc_regs``                   Verilator             1
``alloc_first_cycle``            Verilator             1
``alloc_boot_classes``           Verilator             1
``alloc_boot_ecc``               Verilator             1
``alloc_boot_ceiling``           Verilator             1
``alloc_boot_wait``              Verilator             1
``alloc_retry_twice``            Verilator             1
``alloc_dup_close``              Verilator             1
``alloc_retry_cross``            Verilator             1
``alloc_pool_reserve``           Verilator             1
``alloc_pool_exhausted``         Verilator             1
``alloc_last_pool_race``         Verilator             1
``alloc_rsp_backpressure``       Verilator             1
``alloc_ceiling_cap``            Verilator             1
``alloc_settings_reject``        Verilator             1
``alloc_malformed``              Verilator             1
``alloc_stale``                  Verilator             1
``alloc_reset_request``          Verilator             1
``alloc_reset_programming``      Verilator             1
``alloc_half_programmed``        Verilator             1
``alloc_verify_relocate``        Verilator             1
``alloc_verify_no_spare``        Verilator             1
``alloc_weak_supply``            Verilator             1
``alloc_burst``                  Verilator             1
``alloc_random``                 Verilator             1
``alloc_random_init``            Verilator             1
``alloc_regs_large``             team's simulator      2
``alloc_boot_classes_large``     team's simulator      2
``alloc_boot_ecc_large``         team's simulator      2
``alloc_boot_ceiling_large``     team's simulator      1
``alloc_pool_reserve_large``     team's simulator      3
``alloc_pool_exhausted_large``   team's simulator      2
``alloc_last_pool_race_large``   team's simulator      1
``alloc_settings_reject_large``  team's simulator      1
``alloc_half_programmed_large``  team's simulator      8
``alloc_verify_no_spare_large``  team's simulator      2
``alloc_weak_supply_large``      team's simulator      3
``alloc_burst_large``            team's simulator      3
``alloc_random_large``           team's simulator      4
``alloc_commit_grant``           Verilator             1
``alloc_commit_relocate``        Verilator             1
``alloc_commit_reset``           Verilator             1
``alloc_marker_stuck``           Verilator             1
``alloc_retry_weak``             Verilator             1
``alloc_retry_zero``             Verilator             1
``alloc_short_pulse``            Verilator             1
``alloc_retry_behind``           Verilator             1
``alloc_commit_refused``         Verilator             1
``alloc_timing_refused``         Verilator             1
``alloc_commit_grant_large``     team's simulator      2
``alloc_marker_stuck_large``     team's simulator      1
``alloc_short_pulse_large``      team's simulator      2
``bira_directed``                Verilator             1
``bira_orders``                  Verilator             1
``bira_power``                   Verilator             1
``bira_fence``                   Verilator             1
``bira_abort``                   Verilator             1
``bira_busy``                    Verilator             1
``bira_back_to_back``            Verilator             1
``bira_reset``                   Verilator             1
``bira_random``                  Verilator             1
``bira_random_init``             Verilator             1
``bira_measure``                 Verilator             18
``lrc_boot``                     Verilator             1
``lrc_boot_overtake``            Verilator             1
``lrc_requests``                 Verilator             1
``lrc_late_answer``              Verilator             1
``lrc_retry_limit``              Verilator             1
``lrc_retry_cross``              Verilator             1
``lrc_refuse``                   Verilator             1
``lrc_unrepairable``             Verilator             1
``lrc_no_entry``                 Verilator             1
``lrc_power_idle``               Verilator             1
``lrc_power_shift``              Verilator             1
``lrc_power_request``            Verilator             1
``lrc_commands``                 Verilator             1
``lrc_regs``                     Verilator             1
``lrc_protocol``                 Verilator             1
``lrc_first_cycle``              Verilator             1
``lrc_reset_request``            Verilator             1
``lrc_random``                   Verilator             1
``lrc_random_init``              Verilator             1
``lrc_requests_large``           team's simulator      1
``lrc_random_large``             team's simulator      2
``lrc_soft``                     Verilator             1
``lrc_soft_refuse``              Verilator             1
``lrc_soft_no_entry``            Verilator             1
``lrc_soft_power``               Verilator             1
``lrc_soft_random``              Verilator             1
``lrc_soft_random_large``        team's simulator      1
``lrc_run_hold``                 Verilator             1
``lrc_report_credit``            Verilator             1
``lrc_run_edge``                 Verilator             1
``lrc_report_limit``             Verilator             1
``repair_boot_small``            team's simulator      43
``repair_boot_large``            team's simulator      281
``repair_latency_large``         team's simulator      134
``repair_power_boot``            Verilator             25
``repair_power_request``         Verilator             12
``repair_unrepairable``          Verilator             12
``repair_refuse``                Verilator             13
``repair_power_shift``           Verilator             18
``repair_mbist_abort``           Verilator             14
``repair_retry_cross``           Verilator             6
``repair_first_shift``           Verilator             15
``repair_soft_rerun``            Verilator             13
``repair_soft_refuse``           Verilator             21
``repair_soft_full``             Verilator             19
``repair_boot_mbist``            Verilator             13
``repair_service``               Verilator             28
``repair_fuse_regs``             team's simulator      24
``repair_soft_rerun_large``      team's simulator      97
``repair_soft_refuse_large``     team's simulator      148
``repair_soft_full_large``       team's simulator      125
``repair_boot_mbist_large``      team's simulator      102
``repair_service_large``         team's simulator      154
``repair_fuse_regs_large``       team's simulator      181
``repair_reload_in_run``         Verilator             14
``repair_grant_in_run``          Verilator             16
``repair_wait_bound``            Verilator             34
``repair_report_burst_large``    team's simulator      85
``repair_answer_burst_large``    team's simulator      92
``pdma_one_job``                 team's simulator      1
``pdma_all_clusters``            team's simulator      1
``pdma_many_jobs``               team's simulator      1
``pdma_malformed``               team's simulator      1
``pdma_end_causes``              team's simulator      1
``pdma_axi_desc_error``          team's simulator      1
``pdma_axi_data_error``          team's simulator      1
``pdma_take_at_error``           team's simulator      1
``pdma_axi_log_error``           team's simulator      1
``pdma_axi_status_error``        team's simulator      1
``pdma_log_wrap``                team's simulator      1
``pdma_reads_in_flight``         team's simulator      1
``pdma_staging``                 team's simulator      1
``pdma_fence``                   team's simulator      1
``pdma_fabric_reset``            team's simulator      1
``pdma_regs``                    team's simulator      1
``pdma_random``                  team's simulator      1
``pdma_answers``                 team's simulator      1
``pdma_all_clusters_large``      team's simulator      1
``pdma_reads_in_flight_large``   team's simulator      2
``pdma_staging_large``           team's simulator      1
``pdma_fence_large``             team's simulator      1
``pdma_regs_large``              team's simulator      1
``pdma_random_large``            team's simulator      1
``pdma_answers_large``           team's simulator      1
``job_regs``                     Verilator             5
``job_one``                      Verilator             7
``job_one_test_mode``            Verilator             5
``job_all``                      Verilator             3
``job_ring_isolation``           Verilator             4
``job_budget``                   Verilator             2
``job_budget_lower``             Verilator             3
``job_malformed``                Verilator             6
``job_axi_err_desc``             Verilator             2
``job_axi_err_data``             Verilator             2
``job_axi_err_log``              Verilator             2
``job_axi_err_status``           Verilator             2
``job_log_overflow``             Verilator             2
``job_fenced``                   Verilator             3
``job_reset``                    Verilator             2
``job_all_large``                team's simulator      25
``job_random_1``                 Verilator             4
``job_random_2``                 Verilator             8
``job_slots_full``               Verilator             13
``job_late_log``                 Verilator             7
``job_off_at_reset``             Verilator             3
``job_fence_ending``             Verilator             2
``job_fence_power``              Verilator             3
``job_reg_table``                Verilator             104
``job_reg_table_large``          team's simulator      23
``job_cluster_regs``             Verilator             47
``job_irq_sources``              Verilator             3
``job_report_flood``             Verilator             21
``job_irq_alloc``                Verilator             7
``job_irq_alloc_large``          team's simulator      26
``job_irq_alloc_short``          Verilator             7
``job_answers_3``                Verilator             1
``job_answers_8``                Verilator             2
``job_answers_9``                Verilator             1
``job_answers_2048``             Verilator             13
``share_fair``                   team's simulator      243
``share_isolation``              team's simulator      291
``share_weights``                team's simulator      246
``fence_power_vc``               team's simulator      163
``fence_hung_polled``            team's simulator      14
``fence_slow_axi``               team's simulator      120
``fence_mbist_long``             team's simulator      122
``fence_release``                team's simulator      60
``fence_lrc``                    team's simulator      40
``fence_job_timer``              team's simulator      72
``fence_slow_axi_1100``          team's simulator      85
``fence_lrc_load``               team's simulator      55
``share_deficit_cap``            team's simulator      90
``pace_fence_open``              team's simulator      105
``pace_power_open``              team's simulator      113
``pace_same_cluster``            team's simulator      84
``pace_slot_rewrite``            team's simulator      101
``pace_slot_regs``               team's simulator      39
``pace_lone_cluster``            team's simulator      55
``share_polled``                 team's simulator      392
``pace_ready_phase``             team's simulator      57
``share_isolation_mid_turn``     team's simulator      272
``share_slow``                   team's simulator      327
``share_slow_fence``             team's simulator      214
``share_isolation_held``         team's simulator      272
``share_refill``                 team's simulator      15
``share_refill_large``           team's simulator      40
``share_refill_large_four``      team's simulator      45
``share_room``                   team's simulator      10
``share_room_l2``                team's simulator      10
``share_room_l2_large``          team's simulator      50
``share_room_l2_large_four``     team's simulator      50
``share_room_large``             team's simulator      50
``share_room_sixteen``           team's simulator      50
``share_room_sixteen_staged``    team's simulator      50
``share_room_fence``             team's simulator      10
``share_room_fence_c2``          team's simulator      10
``share_room_fence_c0``          team's simulator      10
``share_room_fence_l2``          team's simulator      10
``share_room_fence_large``       team's simulator      40
``share_room_fence_large_c4``    team's simulator      30
``share_room_slow``              team's simulator      30
``share_room_slow_c1``           team's simulator      30
``share_room_slow_c0``           team's simulator      30
``share_room_slow_l2``           team's simulator      30
``share_room_slow_large``        team's simulator      160
``share_room_slow_large_c7``     team's simulator      190
``share_room_slow_large_l2``     team's simulator      140
``share_allow_slot``             team's simulator      10
``share_allow_mix``              team's simulator      10
``share_allow_wait``             team's simulator      10
``share_allow_wait_l1``          team's simulator      10
``share_allow_new_job``          team's simulator      10
``share_fair_s9``                make test-full only   243
``share_isolation_s9``           make test-full only   291
``share_weights_s9``             make test-full only   246
``share_fair_s10``               make test-full only   243
``share_isolation_s10``          make test-full only   291
``share_weights_s10``            make test-full only   246
``share_fair_s11``               make test-full only   243
``share_isolation_s11``          make test-full only   291
``share_weights_s11``            make test-full only   246
``share_fair_s12``               make test-full only   243
``share_isolation_s12``          make test-full only   291
``share_weights_s12``            make test-full only   246
``share_polled_s9``              make test-full only   392
``share_polled_s10``             make test-full only   392
``share_polled_s11``             make test-full only   392
``share_polled_s12``             make test-full only   392
===============================  ====================  ==========
