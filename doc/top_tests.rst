===================================
Host Access Path Top-Level Tests
===================================

1. Testbench
============

The top-level testbench ``tb_top`` holds one instance of the top-level
harness (section 1.1) and the tests of five groups, so each build of hw_top
is compiled once for every top-level test. A test is chosen at run time by
``+GROUP=<group>`` and ``+TEST=<name>``. The group is needed because two
groups have tests of the same name (``regs`` and ``random``). Each group
keeps its helpers, monitors and whole-run checks in a block of its own in
``tb_top.sv``, and its monitors check only while one of its tests runs.
The instances of the answer-time monitor (``repair``) and the link monitor
(``share``) sit outside the group blocks, because Verilator fails on a task
that reads an instance inside a generate block. The idle checker sits
outside them too, as one process for the ``path``, ``repair`` and ``share``
groups. It fails a test when a scan, SRAM or repair output, an AXI valid,
the fuse strobe or ``PREADY`` is active from the second clock edge inside a
fabric reset, or when a cluster's scan, SRAM or repair output is active from
the fourth clock edge after its power good falls. The groups are listed
below.

==========  =================================  ==========  ======  ======================================
Group       Test names                         Fuse macro  Builds  Test plan
==========  =================================  ==========  ======  ======================================
``top``     ``top_``                           idle        both    this document
``path``    ``path_``                          idle        both    Host-to-Cluster Path Test Plan
``repair``  ``repair_``                        answers     both    Test, Repair and Reboot Test Plan
``job``     ``job_``                           answers     both    Pattern DMA Test Job Test Plan
``share``   ``share_``, ``fence_``, ``pace_``  answers     large   Weighted Sharing and Fencing Test Plan
==========  =================================  ==========  ======  ======================================

The tests of the ``share`` group name clusters of the large build, so the
small build holds none of them and fails such a test at once. The clock,
the power-up resets, the watchdog, the error count and the verdict are the
same for every group. The fabric clock runs at 2.78 ns. Both resets are
asserted at power-up and the fabric reset is released in mid-cycle. The
watchdog limit depends on the group and the test (4,000,000 fabric cycles
for the ``top`` group) and ``+WATCHDOG=n`` changes it. When it expires the
run prints ``FAIL <test>`` with what the models still wait for and ends with
``$fatal``. Each test prints one verdict line, ``PASS <test>`` or ``FAIL
<test>: <reason>``, calls ``$error`` on every failed check and ends with
``$finish``.

The ``top`` group drives hw_top from a JTAG host and an APB host and checks
every answer against the hub part of the transaction-level reference model.
The fuse macro is left unanswered, so the allocator stays in its boot read
and the repair caches stay idle, and no test sends a packet to a cluster.
The expected values come from the Interface Specification (sections 3, 4, 9
and 11) and no design internals are read. TCK runs at 20 ns by default with
its edges 333 ps off the fabric grid, a ratio of 7.19 that walks the phase
of every crossing. A test may change the TCK period and phase or slow the
fabric clock.

``tb_top`` takes the build parameters of hw_top (``MeshX``, ``MeshY``,
``Srams``, ``FuseRecords``) and passes them down, so both builds are run from
one testbench by parameter overrides. The testbench and the ``top`` group
are made of the files listed below.

================================  =====================================================
File                              Contents
================================  =====================================================
``dv/top/tb_top.sv``              Clock, resets, checks, watchdog, the group blocks
                                  and test selection
``dv/top/tb_top_access.svh``      TAP, register, lock, same-cycle and interrupt tests
``dv/top/tb_top_reset.svh``       Reset tests and the random-start smoke test
``dv/top/tb_top.f``               File list of the testbench
``dv/top/hw_top_harness.sv``      Top-level harness
``dv/top/tb_harness_pins.svh``    Harness instance and its pins
``dv/top/tb_top_hosts.svh``       One process for each host model
``dv/top/hw_harness_pkg.sv``      Cluster model settings and the sampled links
``dv/top/hw_rtr_probe.sv``        Probe bound to every router's flit and credit ports
``dv/top/hw_tile_probe.sv``       Probe bound to every tile's fence and chain status
``dv/top/hw_sched_probe.sv``      Probe bound to the scheduler's SCAN hand-over
``dv/top/tb_repair_latency.sv``   Spare request answer times (``repair`` group)
``dv/top/tb_share_monitor.sv``    Injection link counts (``share`` group)
``dv/bfm/hw_jtag_host.sv``        JTAG host
``dv/bfm/hw_apb_host.sv``         APB host
``dv/bfm/bfm.f``                  File list of the hosts
``dv/ref/hw_ref_hub.svh``         Hub register file, lock and interrupt model
================================  =====================================================

1.1 Top-level harness
---------------------

The harness, ``hw_top_harness``, holds hw_top with everything on its pins.
The testbench keeps the clock, the fabric reset, the power switch controls
and the checks. The harness takes the parameters listed below.

===============  ==============  ============================================================
Parameter        Default         Meaning
===============  ==============  ============================================================
``MeshX``        2               Mesh columns
``MeshY``        2               Mesh rows
``Srams``        16              SRAMs of each cluster
``FuseRecords``  32              Records of the fuse store
``MaxDefects``   16              Defects that each SRAM model holds
===============  ==============  ============================================================

The input ``fuse_idle_i`` leaves the fuse macro unanswered when high. The
testbench sets it before the first clock edge for the ``top`` and ``path``
groups and holds it for the whole run.

The harness contains the following models:

* the JTAG host (``u_jtag``) and the APB host (``u_apb``),
* the AXI memory (``u_mem``), reset with the fabric, with a read latency of
  100 cycles and a write latency of 20,
* the fuse macro (``u_fuse``), blank and kept across fabric resets,
* for every cluster a power switch and a cluster model with a cell model on
  every SRAM, the whole repair chain and the 16 scan chains.

The memory and the cluster models are clocked from the third edge inside
the power-up reset, so that outputs that start from random values are reset
first. A fabric reset ends a repair chain load in the cluster models without
power loss, so the next load counts its shifts afresh. The testbench sets
the cluster models through a queue of settings per cluster, applied at the
next falling edge, and reads their bus and chain errors, scan counts, chain
cells and repair words from the harness.

The harness shows every pin of hw_top to the testbench, and the links that
the monitors need. These are taken by probes bound to the flit and credit
ports of every router and to the fence and chain status ports of every
tile, which sample them at each falling edge, so no monitor names a net
inside hw_top. The links shown are listed below.

====================  ========================================================
Port                  Link
====================  ========================================================
``ctrl_flit_o``       Controller to router (0,0) west
``ctrl_credit_o``     Credits of router (0,0) west to the controller
``ctrl_in_flit_o``    Router (0,0) west to the controller
``alloc_in_flit_o``   Router (0,0) south to the allocator
``alloc_out_flit_o``  Allocator to router (0,0) south
``tile_out_flit_o``   Every output port of every router
``fence_o``           Fence of every tile
``chain_loaded_o``    Repair chain loaded, of every tile
====================  ========================================================

2. Host models
==============

2.1 JTAG host
-------------

The JTAG host runs TCK freely and holds the TAP in Run-Test/Idle between
scans. TMS and TDI change on the falling edge of TCK and TDO is sampled on
the rising edge. TCK edges sit on a grid of half periods from a start time,
so a new period or phase takes effect at the next edge. Every scan checks
``tdo_oe_o`` high in Shift-IR and Shift-DR and every Capture-IR value, and
counts a fault as a protocol error. The tasks are listed below.

==========================  ==================================================================
Task                        Action
==========================  ==================================================================
``set_tck``                 Sets the TCK period and the time of its first edge
``reset_by_tms``            Five TMS high cycles, then Run-Test/Idle
``reset_by_trst``           Asserts ``trst_ni`` at once, releases it on a falling TCK edge
``trst_assert``             Asserts ``trst_ni`` at once, for a test that times its release
``trst_release``            Releases ``trst_ni`` on a falling edge, then Run-Test/Idle
``ir_scan``                 Scans one instruction and returns the captured value
``dr_scan``                 Scans up to 128 bits, can assert ``trst_ni`` before a given bit
``read_idcode``             IDCODE data register scan
``measure_dr``              Length of the selected data register, by a pattern shifted through
``fabric_start``            Launches one FABRIC access and returns after Update-DR
``fabric_capture``          One FABRIC capture, returns status and read data
``fabric_wait``             Captures until the status leaves BUSY, at most ``max_polls`` times
``fabric_read``             ``fabric_start`` and ``fabric_wait`` of a read
``fabric_write``            ``fabric_start`` and ``fabric_wait`` of a write
==========================  ==================================================================

The host counts the end of each shift (``shift_count``) and each Update-DR
(``update_count``), so a test can place an APB transfer or a reset on an
exact fabric cycle after a JTAG launch.

2.2 APB host
------------

The APB host drives one transfer at a time from the rising edge of
``clk_i``. ``transfer``, ``read`` and ``write`` return the read data and
PSLVERR at the edge that samples PREADY high. A delay argument places the
setup phase on the (delay+1)-th rising edge after the call, which lines an
APB access up with a JTAG access. A transfer without PREADY after 10,000
cycles is an error.

3. Reference model
==================

``hw_ref_hub`` executes host accesses in order and returns the expected
outcome (done, refused, unmapped) with the expected read data and a mask of
the bits it predicts. It holds the lock owner, SCRATCH, the interrupt status
and enable, and the staging words and pending flag of each host. Same-cycle
accesses are applied APB first, then JTAG. The following readings of the
specification are built into it.

* A write by a host that does not own the lock is refused, whichever
  register it addresses, read-only registers included.
* A refused write to an unmapped address may report DENIED or ERROR on JTAG.
* BREAK of a free lock or of an APB lock, and owner writes to read-only
  registers, have no specified outcome and are not checked.
* SCRATCH and IRQ_ENABLE have no specified reset value and are checked only
  after a write. Lock owner, interrupt status and staging are zero after a
  fabric reset.
* Of each register only the specified fields are compared. Of IRQ_STATUS only
  bit 2 (lock broken) is compared, because the other bits belong to other
  units.

4. Tests
========

The tests are listed below. Each starts after both resets and selects itself
with ``+TEST=<name>``.

================  =================================================================================
Test              Stimulus and checks
================  =================================================================================
``idcode``        IDCODE right after ``trst_ni`` with no instruction scanned, after a TMS reset,
                  and at TCK periods of 20, 27 and 33.3 ns; Capture-IR value 0b0001
``ir_walk``       Every 4-bit instruction: captured IR, data register length by a pattern
                  shifted through (IDCODE 32, FABRIC 44, all others 1) and captured value
``regs``          ID, BUILD, LOCK, SCRATCH and interrupt registers read by both hosts, SCRATCH and
                  IRQ_ENABLE written and read back by the lock owner of each host
``lock``          Claim, second claim, release by the owner and by the other host, writes by the
                  non-owner, BREAK with the key, a wrong key and no key, JTAG BREAK of an APB lock
                  and of its own, partial strobes, lock op zero, unmapped reads and writes (0x018,
                  0x0FC, 0x500) from both hosts
``race``          Same-cycle accesses, placed by calibration (section 4.1): two claims (APB one
                  cycle early, same cycle, one cycle late), BREAK against a JTAG write, APB claim
                  against JTAG release, APB release against JTAG claim, two SCRATCH writes
``staging``       JTAG stages 4 INJ_DATA words, APB breaks the lock: JTAG staging reads zero,
                  JTAG INJ_COMMIT is DENIED, JTAG INJ_STATUS shows nothing pending, APB staging is
                  its own
``irq``           Lock-broken status raises ``irq_o`` only while enabled, JTAG clear refused,
                  zero written and partial strobes clear nothing, W1C clears, second break
``random``        160 sequential accesses from a random host to random access-unit registers
                  with random lock operations, keys, data and strobes (``+OPERATIONS=n``)
``fabric_reset``  ``rst_ni`` 1, 3, 5 and 8 ns after a JTAG claim and after a SCRATCH write is
                  launched, and a claim launched in reset: status ABORTED, the lock stays free and
                  SCRATCH never takes the written value, also 500 cycles later
``tap_reset``     ``trst_ni`` 1 to 150 ns after a SCRATCH write is launched, in Shift-DR and on
                  the start bit, and with the fabric clock slowed to 1 MHz so that the old
                  handshake is still open: the new write sees BUSY only while it may, then
                  completes, and APB reads of SCRATCH see old, cut (at most once) and new values in
                  that order
``first_cycle``   APB transfer started in reset (PREADY low throughout, completes after), APB
                  setup on the first edge after ``rst_ni`` rises, JTAG right after ``trst_ni``,
                  JTAG claim launched as ``rst_ni`` rises and one TCK later (status OK with JTAG
                  owning the lock, or ABORTED with the lock free)
``smoke``         Cluster, AXI and fuse outputs idle in reset, control outputs known after it,
                  register access from both hosts; run from a random initial state
================  =================================================================================

4.1 Same-cycle calibration
--------------------------

TCK is set to 8 fabric clock periods, its edges 500 ps after a rising
fabric edge, so every JTAG launch meets the fabric clock at the same phase.
With the lock-broken status bit set, a JTAG write of IRQ_ENABLE gives the
number of fabric edges from the end of its shift to ``irq_o`` rising. An APB
write of IRQ_ENABLE started a known number of edges after the same point
gives the APB latency. Their difference is the APB delay at which both hosts
reach the register file in one cycle. The test prints the values it found.

5. Running
==========

The file lists use ``HW_ROOT``, which must name the repository root. The
simulator run of one test is the following, with ``-GMeshX=4 -GMeshY=4
-GSrams=64 -GFuseRecords=128`` added for the large build and
``--two-state=random:<seed> --two-state-module hw_top`` for a random start.
The make include of the tools folder holds the command.

.. code-block:: sh

   export HW_ROOT=$PWD
   <simulator> -f rtl/hw_top.f -f dv/models/macros.f -f dv/ref/ref.f -f dv/bfm/bfm.f \
       -f dv/models/models.f -f dv/top/tb_top.f --top tb_top --seed 1 +GROUP=top +TEST=regs

In Verilator the tests are run by ``make test-verilator ONLY=top_``, which
builds the testbench once for each build with the options that the
Verification Plan (section 2.1) gives, and ``+verilator+rand+reset+2`` gives
a random start.

With the harness in place the 15 ``top_`` tests passed in the team's
simulator. Verilator verilated the large build of the access tests, then a
testbench of their own, in 107 s of processor time (25 minutes of wall time
at a load average near 70), and its compilation and the Verilator runs of
the ``top_`` tests were not finished in that round.

6. OpenOCD session
==================

``dv/openocd/run.sh`` (``make openocd``) builds a Verilator simulation of
hw_top whose TAP pins come from a remote_bitbang server in
``dv/openocd/hw_bitbang.c``. The server listens on 127.0.0.1 only and ends
when the client quits or disconnects, after 10 s without a command, after
120 s or after 20 million commands. Every TCK level lasts 10 ns. OpenOCD then
runs ``dv/openocd/hw_tap.cfg``: it declares the TAP with its IDCODE and
Capture-IR value, reads IDCODE, and for every 4-bit instruction shifts a
64-bit pattern through the data register to find its length. The script
checks IDCODE 0x14850001 and lengths of 32 for IDCODE, 44 for FABRIC and 1
for every other code, and prints ``PASS openocd`` or ``FAIL openocd:
<reason>``.

7. Register table and interrupt sources
========================================

Every register of the hub and of a cluster, and every interrupt source, is
tested from the hosts by seven tests of the ``job`` group (Pattern DMA Test
Job Test Plan), for which the fuse macro and the AXI port answer, so the
allocator and the repair caches boot and jobs can run. The tests are listed
below.

=========================  ======  ===============================================================
Test                       Build   Contents
=========================  ======  ===============================================================
``job_reg_table``          small   Hub register table from both hosts (section 7.1)
``job_reg_table_large``    large   The same table in the large build, from APB alone
``job_cluster_regs``       small   Cluster register table through ``REG_RD`` and ``REG_WR``
                                   (section 7.2)
``job_irq_sources``        small   Interrupt bits 0 to 5 (section 7.3)
``job_irq_alloc``          small   Interrupt bit 6 from fuse faults (section 7.4)
``job_irq_alloc_large``    large   The same in the large build
``job_irq_alloc_short``    small   The same, with the sticky bit also cleared while the
                                   reserve is short (section 7.4)
=========================  ======  ===============================================================

7.1 Hub register table
----------------------

The table is a constant list in the testbench, written from the register
maps of the Interface Specification (sections 9.2, 10.6, 13.3, 13.4 and
14.7). Each row holds an address, an access kind, a reset value, the bits
whose reset value the specification gives, the bits of the register's
fields and two legal values to write. Per-cluster and per-record arrays get
one row for each entry of the build. Another register is added as one more
row. The access kinds and what is checked for each are listed below.

==========  ==========================================================================
Kind        Checks
==========  ==========================================================================
RW          Reset value. A write by the host without the lock is refused (PSLVERR or
            DENIED) and the value is unchanged. The owner writes both values and
            the reset value back, each read back under the fields.
RO          Reset value. Refused write without the lock. A write by the owner may be
            answered either way and leaves the value unchanged.
WO          The read answers without error. Refused write without the lock. No write
            by the owner, because each write has an effect.
Side        RW registers whose writes act (``IRQ_STATUS``, ``CL_CTRL``, ``LOG_HEAD``,
            ``RING_CTRL``): reset value and the refused write without the lock only.
Unmapped    Entries past the build's clusters and records: reads and writes of both
            hosts answer PSLVERR or an error status.
==========  ==========================================================================

Bits outside the fields must read zero in every row. ``LOCK`` is read by
both hosts before, between and after the passes. The test runs two passes,
APB owning the lock in the first and JTAG in the second, each starting from
the reset values that the first pass restores. APB makes every access of the
table. A JTAG access costs about 700 fabric cycles, so JTAG covers every
register once, not every entry of an array: in the APB pass it reads the
first entry of each array and every other row at reset and is refused
without the lock, and in its own pass it writes one value and the reset
value back to each RW row of that set. The test then checks that no memory
read was issued. The large build's run (``+APB_ONLY``) leaves JTAG out, since
its JTAG accesses would repeat those of the small build and took most of its
run time, and adds the array entries of the larger build.

The writes that act are tested where their effect is checked: the lock by
``top_lock`` and ``top_race``, ``IRQ_STATUS`` by ``top_irq`` and
``job_irq_sources``, ``CL_CTRL`` by ``job_fenced`` and the fence tests,
``INJ_COMMIT`` and ``CQ_POP`` by the path tests, the DMA's ring and log
registers by ``job_regs``, and the allocator's commits by
``repair_fuse_regs`` and the repair tests.

7.2 Cluster register table
--------------------------

The cluster registers (Interface Specification, section 8.2) are reached
by ``REG_RD`` and ``REG_WR`` commands that the lock owner stages in
``INJ_DATA`` and commits. The answer is taken from the completion queue,
past any cache report, and popped. The table of the cluster farthest from
the hub is run from APB: every row is read at reset, and each RW row is
written with both values and its reset value, each read back. For the RW
rows of the NI and the repair enable a commit by the host without the lock
is refused. In the JTAG pass the NI's registers and ``LRC_CONFIG`` are run
with one value and the reset value. ``NI_ID`` of every cluster is read
last. A host without the lock cannot stage or commit, so no refused write
reaches a cluster, and writes to a cluster's read-only registers are not
sent.

7.3 Interrupt sources
---------------------

Each source is raised with ``IRQ_ENABLE`` clear. The test waits for its
status bit, checks that no other of bits 0 to 5 is set and that ``irq_o``
stays low, sets the bit's enable and sees ``irq_o`` high, clears the enable
and sees it low, sets it again and clears the status bit, after which
``irq_o`` must be low and the bit clear. The sources and their clears are
listed below.

===  ====================  ==========================================  ==========================
Bit  Source                Cause in the test                           Clear
===  ====================  ==========================================  ==========================
0    Completion queue      ``REG_RD`` of ``NI_ID`` answered by         ``CQ_POP``, after a
                           cluster 1                                   write of one that must
                                                                       leave it set
1    Fence                 Host fence of cluster 1                     Write of one
2    Lock broken           APB breaks a JTAG lock                      Write of one
3    Injection error       Owner's commit of 0 flits                   Write of one
4    Job done              Job with the interrupt bit ends OK          Write of one
5    Job error             Job above ``POWER_BUDGET`` ends ERROR       Write of one
6    Allocator error       A granted record fails its programming      ``ALLOC_CTRL[1]`` and a
                           (``job_irq_alloc``, section 7.4)            write of one
7    Fuse programming      ``repair_fuse_regs``                        --
===  ====================  ==========================================  ==========================

7.4 Allocator error
-------------------

Bit 6 is raised when ``reserve_broken`` or ``fuse_no_spare`` goes from clear
to set, and both need a record lost after the boot. ``job_irq_alloc`` causes
each of them through a real fuse fault met while a granted record is
programmed. Its expected values come from the allocator, cache, repair
analysis and path parts of the reference model.

The fuse macro model is loaded, during a fabric reset, with every record
lost except the top three. Even records have one marker blown and odd ones
are valid records with two data bits flipped, so the boot read finds them
lost by rows 2 and 3 of its table (Interface Specification, section 12.2).
The test checks that the boot read takes one read of each record in order
and that ``ALLOC_STATUS``, ``ALLOC_COUNTS``, ``ALLOC_FUSE``,
``ALLOC_FUSE_RESULT`` and every ``ALLOC_ACTIVE``, ``ALLOC_STATE`` and
non-free ``ALLOC_SHADOW`` entry match the model, and it repeats that check
after every step below. The cluster farthest from the hub then gets a quota
of the three free records, with no caps, and fuse programming by commit
with a retry limit of 1. The steps are listed below.

===  ==========================================================  ===============================
#    Stimulus                                                    Expected
===  ==========================================================  ===============================
1    One stuck-at-0 cell in SRAM 0, found by an ``MBIST_RUN``    One spare asked for and granted,
     through the injection registers                             the lowest free record waiting
2    A data bit of that record's target stuck at 0 in the        Record lost, its repair moved to
     macro, then a fuse commit                                   the next free record and
                                                                 programmed, ``reserve_broken``
                                                                 set (1 record free against an
                                                                 unused quota of 2), bits 6 and
                                                                 7 set
3    Quota lowered to 2 and ``ALLOC_CTRL[1]``                    ``reserve_broken`` clear and
                                                                 staying clear
4    The same on SRAM 1 and the last free record                 Record lost with no record left,
                                                                 ``fuse_no_spare`` set, the
                                                                 owner keeps its count, bits 6
                                                                 and 7 set
===  ==========================================================  ===============================

After each fault the test sees bits 6 and 7 set and no other, ``irq_o``
low while every enable is clear, clears bit 7, and sees ``irq_o`` high with
the enable of bit 6 set, low when it is cleared and high again when it is
set. After step 2 bit 6 is cleared by a write of one while the sticky bit
stays set, and ``irq_o`` falls. After step 4 ``ALLOC_CTRL[1]`` clears the
sticky bit while bit 6 stays set and ``irq_o`` stays high, and a write of
one then clears it and ``irq_o`` falls. Every fuse operation of each commit
and the fuse contents after it are compared with the model. At the end the
cache's ``LRC_STATUS`` and its two entries, and the repair registers of both
SRAM wrappers, hold the two repairs.

``job_irq_alloc_short`` adds one step after the write of one in step 2.
``ALLOC_CTRL[1]`` is written while the reserve is still short, so
``reserve_broken`` must read set again, and since it was cleared and set,
bit 6 must be raised again and ``irq_o`` must rise (section 7.5). The test
then clears bit 6 and goes on as ``job_irq_alloc``.

7.5 Readings of the specification
---------------------------------

Where the specification leaves a value open, the tables take the readings
listed below.

=====================================  ==============================================================
Case                                   Reading
=====================================  ==============================================================
Bits outside a register's fields       Read zero. The specification says so only for the
                                       allocator's status and fuse registers and the low bits of
                                       ``LOG_BASE`` and ``RING_BASE``.
Reset of the staged settings           ``ALLOC_SETTING`` reads zero, as a reset clears the settings
                                       (Interface Specification, section 13.5).
``PDMA_STATUS[24]`` at reset           One, because ``LOG_SIZE`` resets to 0 and the ring reads
                                       full below 2.
No reset value given                   ``SCRATCH``, ``IRQ_ENABLE``, the completion queue's entry
                                       registers, ``NI_SCRATCH``, the scan and MBIST logs and
                                       counts, ``MBIST_PROGRAM`` and ``LRC_CHAIN``: only bits outside
                                       the fields are checked at reset.
Cluster state after the boot           ``CL_STATUS`` shows power good, 4 CTRL and 4 SCAN credits
                                       and the chain loaded. ``LRC_STATUS`` shows the boot
                                       finished, the chain loaded and repair ready, with no entry,
                                       sequence number unchecked. ``ALLOC_COUNTS`` shows every
                                       record free.
Sticky clear while a condition holds   ``ALLOC_CTRL[1]`` clears ``reserve_broken`` and the shortfall
                                       sets it again in the next cycle (Interface Specification,
                                       section 13.3), which is a rise from clear to set, so interrupt
                                       bit 6 is raised again.
=====================================  ==============================================================

8. Results
==========

Every test was run with seeds 1, 2 and 3 on both builds in the team's
simulator, and with Verilator seeds 1, 2 and 3 on the small build and seed 1
on the large build. All runs passed, as listed below. ``smoke`` was also run
from a random initial state with seeds 1 to 3 on both builds in both
simulators, and with seeds 4 to 8 in Verilator on the small build. The runs
of ``random`` in the team's simulator used 300 operations. Run times are
wall-clock seconds of one run on a shared two-core machine and vary with its
load. These runs were made before the testbench was restructured for
Verilator (Verification Plan, section 2.1). Since then every test has passed
in both simulators in ``make test``, at the seeds of dv/tests.list, on the
design with the allocator, the BIRA and the LRC wired in.

================  ===========  ===========  ===============  ===============
Test              Small        Large        Small Verilator  Large Verilator
================  ===========  ===========  ===============  ===============
``idcode``        pass, 2 s    pass, 6 s    pass, 1 s        pass, 1 s
``ir_walk``       pass, 5 s    pass, 7 s    pass, 2 s        pass, 9 s
``regs``          pass, 7 s    pass, 7 s    pass, 6 s        pass, 17 s
``lock``          pass, 7 s    pass, 7 s    pass, 5 s        pass, 13 s
``race``          pass, 7 s    pass, 7 s    pass, 5 s        pass, 13 s
``staging``       pass, 7 s    pass, 8 s    pass, 4 s        pass, 10 s
``irq``           pass, 2 s    pass, 5 s    pass, 1 s        pass, 3 s
``random``        pass, 14 s   pass, 22 s   pass, 18 s       pass, 54 s
``fabric_reset``  pass, 8 s    pass, 12 s   pass, 5 s        pass, 17 s
``tap_reset``     pass, 7 s    pass, 12 s   pass, 5 s        pass, 35 s
``first_cycle``   pass, 3 s    pass, 8 s    pass, 1 s        pass, 4 s
``smoke``         pass, 6 s    pass, 8 s    pass, 2 s        pass, 8 s
================  ===========  ===========  ===============  ===============

The calibration of ``race`` saw the JTAG write on ``irq_o`` 21 fabric edges
after the end of its shift, and an APB write started with a delay of 4 after
8 edges, so the two hosts meet in one cycle at an APB delay of 17.

The OpenOCD session (``make openocd``) read IDCODE 0x14850001 and found data
registers of 32 bits for IDCODE, 44 for FABRIC and 1 for each of the other 14
instructions.

The tests of section 7 were run at the seeds of the test list in both
simulators, with the results listed below. The cycles are those of the
team's simulator.

=========================  ======  ========  ==========  ==========
Test                       Build   Cycles    Team sim    Verilator
=========================  ======  ========  ==========  ==========
``job_reg_table``          small   164,148   pass        pass
``job_reg_table_large``    large   22,687    pass        pass
``job_cluster_regs``       small   87,956    pass        pass
``job_irq_sources``        small   4,991     pass        pass
``job_irq_alloc``          small   11,747    pass        pass
``job_irq_alloc_large``    large   31,291    pass        pass
``job_irq_alloc_short``    small   12,023    pass        pass
=========================  ======  ========  ==========  ==========

All seven tests passed in both simulators. The allocator's change to the
rise of interrupt bit 6, described below, came later. After it,
``job_irq_alloc_short`` was run again in both simulators and
``job_irq_alloc`` in the team's simulator, and both passed.
``job_irq_alloc_large`` was not run again after it. ``job_cluster_regs``
once failed in Verilator from the random start of seed 155, on the crossing
assertions of ``hw_access_cdc_tck`` inside the power-up reset, as
``job_off_at_reset`` did. It passes since those assertions are held off
during reset. The hub table has 129 rows in the small build and 334 in the
large one. Most of the cycles of
``job_reg_table`` are its 147 JTAG accesses. It took 48 s in the team's
simulator and 314 s in Verilator with coverage, at a load average of about
50 on the shared 8-core machine. With JTAG, the large build's run took
170,176 cycles and 839 s in Verilator, near the runner's limit of 900 s,
which is why it now runs from APB alone, in 47 s.

The allocator error tests took the same cycles in both simulators. In
``job_irq_alloc`` each fuse commit ended with the fuse operations and
contents that the model gives. The first commit took 26 operations for the
failed record with its retry round and for the programmed replacement, and
the second took 12 in the small build and 14 in the large one, whose target
record has more bits set. ``job_irq_alloc_short`` first failed its two checks
of the second rise, because the allocator raised bit 6 only when the sticky
bit had read clear in the cycle before. The allocator now counts a clear
that the condition sets again as a rise (Spare Allocator, section 8), and
the test passes. ``job_irq_alloc`` also
passed at seeds 1 to 4 in the team's simulator.
