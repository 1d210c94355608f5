====================================
Pattern DMA Test Job Test Plan
====================================

1. Testbench
============

The ``job`` group of the top-level testbench ``tb_top`` (Host Access Path
Top-Level Tests, section 1) runs hw_top in either build with test jobs that
the pattern DMA fetches from memory. Software's side is played by the
testbench:
it writes descriptors and pattern data into an AXI memory model, programs
each cluster's descriptor ring and the miscompare log ring through the hub
registers, and advances ``RING_TAIL``. The DMA reads the descriptors and the
data, the scheduler admits the jobs and sends their packets, the clusters'
scan hosts shift the patterns through the scan chain models, and the DMA
writes each job's status words and log records back to memory. Every job is
checked through what lands in memory and what the registers show.

The top-level harness (Host Access Path Top-Level Tests, section 1.1) holds the JTAG and APB hosts, the AXI
memory model on ``axi_req_o`` and ``axi_rsp_i``, the fuse macro model, and
one cluster model and power switch per cluster. The memory model answers
reads after 90 to 110 cycles and writes after 20, and every ready and every
new R or B beat of it comes with a chance of 70 percent each cycle. It is reset with ``rst_ni``,
as AXI's ``ARESETn``. The scan chains are ready 85 to 100 percent of the
cycles unless a test slows them. Every test starts the design from random
register contents (``+RANDOM_INIT``).

Expected values come from the reference model and the Interface
Specification. No RTL body is read. The group is made of the files listed
below.

==========================  ===========================================================
File                        Contents
==========================  ===========================================================
``tb_top.sv``               Block ``g_job``: the files below and test selection
``tb_job_monitor.svh``      AXI monitor, job ends, MBIST runs, scan shifts, outputs in
                            reset
``tb_job_host.svh``         Register accesses, memory calls and cluster settings
``tb_job_steps.svh``        Ring and log models, posting, end-of-job scoreboard
``tb_job_tests.svh``        Register, normal job, admission, fence and log tests
``tb_job_errors.svh``       Malformed descriptor, AXI error and reset tests
``tb_job_review.svh``       Tests of design review findings R4, R8 and R10
``tb_job_fence.svh``        Fences that meet an ending job or a power fall
``tb_job_regs.svh``         Register table, cluster registers and interrupt sources
                            (Host Access Path Top-Level Tests, section 7)
``tb_job_flood.svh``        Cache report flood beside every cluster's jobs
``tb_job_irq_alloc.svh``    Allocator error interrupt from fuse faults (Host Access Path
                            Top-Level Tests, section 7.4)
``tb_job_answers.svh``      Answer counts of job packets at chain lengths of 3, 8, 9 and
                            2,048, with the monitor of takes and ``SCAN_RESULT`` messages
``hw_pdma_probe.sv``        Probe bound to hw_pdma's offer and take ports
``hw_ref_job.svh``          Job and log reference, in ``hw_ref_pkg``
==========================  ===========================================================

The hosts, the memory model, the checked register access, the set-up steps
and the checks each run in a process of their own, and each test in a fork
branch of its own, as the Verification Plan (section 2.1) describes.

2. Reference model
==================

A job is planned before it is posted. Its scan run is built by the scan
reference with random stimulus, 85 percent of the bits compared, and the
expected values from the chain model's capture function. Failures are
planted in one of three ways: a capture fault in the chain model mirrored
in the reference, a single expected bit inverted with its mask set, or every
expected bit of a pattern inverted. The scan reference then gives each
pattern's ``SCAN_RESULT`` (fail bit and failing-bit count), from which the
job reference derives the descriptor's end words and the log records.

The job reference also gives every packet as the DMA must offer it
(Interface Specification, section 14.3): its length, its last flag and the
count of answers that the scheduler reserves for it. The ``SCAN_SETUP``
gives 1. A ``SCAN_DATA`` packet of a chain of 8 cells or more gives the
number of windows 1 to ``N`` whose last slice it carries, which the
reference finds by walking the windows, and one of a shorter chain gives
the bound ``1 + floor(7 / L)``. The pattern DMA's unit testbench takes its
expected offers from the same function.

The descriptor is written as section 14.2 of the Interface Specification
lays it out. Word 4 starts with its done bit clear, and words 5 to 7 hold
random values. The expected end of a job is given below.

=====================================  ========================================================
End                                    Words 4 and 5 as read from memory
=====================================  ========================================================
Whole run                              OK or FAIL, cause NONE, done, results ``N``, failing
                                       patterns as the scan reference counts them
Error with no result                   ERROR with its cause, results and failing patterns zero
(malformed, over budget, descriptor
read)
Error or fence during the run          ERROR with its cause or FENCED, at most the results
                                       that the packets before the error can cause, and
                                       failing patterns equal to the failing ones among the
                                       first ``results`` patterns
Status write answered with an error    Words 4 and 5 keep the values written before the job
=====================================  ========================================================

Words 0 to 3, 6 and 7 must keep the values written. A job's log records are
the failing results among the results it received, in pattern order, each
with cluster, ring index, pattern, failing bits and the descriptor's
``addr`` field. The log scoreboard keeps one queue of expected records per
cluster. The records between the log ring's previous tail and ``LOG_TAIL``
must take, in log order, the front of their cluster's queue, and their
sequence numbers must count up from the number of failing results seen since
reset. When records are dropped, only one cluster has failing results, and
the records written are its first ones. ``LOG_DROPPED`` must grow by the
rest, and their sequence numbers are skipped. After each check the
testbench moves ``LOG_HEAD`` to the tail, as software does.

After a job that ran whole, the cells of every chain must hold the stimulus
of window ``N``, and the chain model must have captured once for each
pattern run since its length was set.

The cache reports of ``report_flood`` are predicted by the other models of
the reference package. The March model runs March C- over the planted
defects and gives the failing words, the analysis rules give the BIRA's
result, and the cache model gives the report that the result causes. The
path model turns the failing words into the ``MBIST_FAIL`` and ``COMPL``
answers of each run.

3. Checks
=========

Besides the scoreboard, the registers and pins listed below are checked.

==================================  ==========================================================
Item                                Rule
==================================  ==========================================================
``RING_CTRL[c]``                    Once the ring is still: head, enabled, stopped, no job in
                                    progress, last end status and cause, status-write bit
``PDMA_JOBS``, ``PDMA_COUNTS``      Jobs ended since reset. Malformed descriptors, jobs ended
                                    ERROR and AXI error responses since the last clear, the
                                    last two within the bounds that a test sets
``IRQ_STATUS``                      Bit 4 set when a job that asks for it ended other than
                                    ERROR, bit 5 when a job ended ERROR or its status write
                                    failed, both clear otherwise, then cleared by writing one.
                                    Bits 1 and 3 clear
``JOB_STATUS``, ``CL_CTRL[c]``,     When all jobs have ended: nothing admitted or ready, no
``PDMA_STATUS``, ``FENCE_STATUS``   read outstanding, no staging slot in use, only the fenced
                                    clusters the test expects
AXI reads                           Each address is a descriptor of 1 beat or a 64-byte slot
                                    of a posted job's data of 4 beats, in order with the last
                                    flag on the last beat, at most 16 outstanding
AXI writes                          One beat each, a status write with strobes ``0x00FF`` at
                                    the descriptor plus 16 or a write into the log ring, at
                                    most 4 outstanding, one status write per job
Memory model                        ID 0, INCR, 16-byte beats, cache 0b0011, prot 0, valid and
                                    payload held until ready, ``aw_valid`` and the first
                                    ``w_valid`` of a write raised together, no burst across
                                    4 KB, no valid or ready in reset
Outputs in reset                    Every AXI valid and ready, scan output, ``PREADY`` and the
                                    fuse request low
Packets taken (``answers_`` tests)  Length, answer count and last flag of every packet taken,
                                    sampled at hw_pdma's ``pkt_info_o`` and ``take_valid_i``, in
                                    take order against the job reference. A take whose offer
                                    was withdrawn in its cycle names the offer of the cycle
                                    before.
``SCAN_RESULT`` (``answers_``       Every ``SCAN_RESULT`` on the controller's inbound link, in
tests)                              order for each cluster, with the job's ring index as tag
                                    and the reference's pattern, fail bit and failing-bit count
``SCHED_STATUS`` (``answers_``      Bits [15:8] and [23:16] zero at the end: no message found
tests)                              its reservation missing and none was dropped
==================================  ==========================================================

Every failed check calls ``$error`` and is counted. A test ends with one line
``PASS <test>`` or ``FAIL <test>: <count> errors, first: <failure>``. A wait
for a job's end that times out prints the state of every ring, cluster and
open job. A watchdog ends a test after 400,000 cycles.

4. Tests
========

A test is chosen by ``+TEST=<name>``. Each test claims the lock from APB,
sets up the memory, the log ring and every cluster's ring, and enables
interrupt bits 4 and 5. The tests are listed below.

======================  ===================================================================
Test                    Stimulus and checks
======================  ===================================================================
``regs``                Reset values of the scheduler's job and fence registers and of
                        every DMA register of section 14.7, read by APB and JTAG. Writes
                        without the lock from both hosts. Refused values: a progress
                        timeout below 1,024, weights of 0, ``CL_CTRL`` with both bits and a
                        release while ACTIVE, ring sizes of 0, 1 and 257, a tail or log
                        head at the size, base and size while the ring is enabled.
                        ``RING_SIZE`` and ``LOG_SIZE`` writes clear head and tail. An empty
                        enabled ring makes no read. Writes to read-only registers change
                        nothing, and unlisted addresses of both windows and other
                        clusters' entries are unmapped.
``one``                 One cluster. A passing job with the end interrupt, seen admitted
                        in ``JOB_STATUS``, ``CL_CTRL`` and ``RING_CTRL`` while it runs,
                        with ``irq_o`` high until the bits are cleared. A failing job with
                        three capture faults and a pattern that fails in every compared
                        bit. A host ``SCAN_SETUP`` committed while a job runs stays pending
                        until the job has ended, which receives every result. A job with
                        the stop bit, after which the next one waits for a restart. A
                        chain of 2,048 cells at a cost equal to the budget.
``all``                 Four jobs in each cluster's ring at once, chains of 16, 1, 7 and
                        13 cells, capture faults and inverted expected bits in two of
                        every three jobs. Prints the most reads outstanding.
``ring_isolation``      Cluster 0's ring of 4 holds three long jobs. Each other cluster's
                        job, posted once cluster 0 shifts, must start before cluster 0's
                        second job ends and end before its third. Cluster 0 then gets more
                        jobs, wrapping its ring, and is disabled while its last job runs.
                        That job must end, and a job posted meanwhile must not be fetched
                        until the ring is enabled again.
``budget``              Budget 100. Cluster 0 runs a job of cost 60. A job of cost 150 on
                        cluster 3 must end ERROR OVER_BUDGET at once. Then a job of cost 50
                        on cluster 1 and a younger one of cost 30 on cluster 2 must both
                        wait, shown by ``JOB_STATUS`` (60, 1 admitted, 2 ready) and the job
                        states, and neither may shift before cluster 0's last shift.
``budget_lower``        Budget 200, cluster 0 admitted at cost 150, jobs of cost 100, 40 and
                        130 ready. The budget is written to 120. The job of 130 must end
                        ERROR OVER_BUDGET at once, cluster 0 must run on, cluster 1 must
                        start after cluster 0's last shift and cluster 2 after cluster 1's.
``malformed``           Each malformed kind (data address not a multiple of 64, wrong
                        length, data past 2^32, no patterns, set-up bits [31:27], control
                        bits [15:12], control bits [31:18], no cost) ends ERROR MALFORMED
                        with no read of its data (memory model counters and the AXI
                        monitor) and stops the ring. The good job behind it runs after a
                        restart, while the other clusters run their own jobs. Then a job
                        whose data ends exactly at 2^32.
``axi_err_desc``        SLVERR on the descriptor read of the second of three jobs of one
                        ring. The first must end OK, the second ERROR AXI_DESC with no data
                        read, the ring stop with interrupt 5, the other rings finish, and
                        the third job run after a restart.
``axi_err_data``        DECERR on the sixth data slot of a job with failing patterns before
                        and after it. The job must end ERROR AXI_DATA with a prefix of its
                        results, and no read of it may be raised more than 2 cycles after
                        the error response. The ring is restarted at once: the next job's
                        ``SCAN_SETUP`` ends the unfinished run and is answered COMPL
                        ERROR, which leaves that job's status alone, so it ends as
                        planned. A host ``SCAN_SETUP`` of no
                        patterns, answered COMPL ERROR, precedes the last restart, after
                        which a job ends normally.
``axi_err_log``         SLVERR on every log write while one job's only failing result is
                        early in the job. It must end ERROR AXI_LOG with its failing
                        result counted, the DMA must raise no read of the job more than 2
                        cycles after the error response, and no other cluster's job is
                        touched. A fresh log ring then takes the next job's records with
                        sequence numbers that count the lost one.
``axi_err_status``      SLVERR on a job's status write. ``RING_CTRL`` must show the
                        status-write bit, cause AXI_STATUS and status ERROR, the ring must
                        stop with interrupt 5, the job's log record must still be written,
                        and a restart must clear the bits and run the next job.
``log_overflow``        A log ring of 4 and a job with 8 failing results: 3 records with
                        sequence numbers 0 to 2, 5 dropped, ``PDMA_STATUS[24]`` set until
                        ``LOG_HEAD`` moves. Two more records wrap the ring, numbered from
                        8. A ring of 1 record drops both of the next job's. A fresh ring
                        of 16 takes 3 more, then ``PDMA_CTRL`` clears ``LOG_DROPPED``.
``fenced``              The host fences cluster 1 (state FENCED, cause host, interrupt 1),
                        then two jobs of cost 900 under a budget of 1000 are posted to it,
                        with jobs on every other cluster. Cluster 1's jobs must end FENCED
                        with no result, the ring must go on, and the others must run.
                        After the release a job runs on cluster 1. A job of the last
                        cluster is fenced by the host after 60 shifts and must end FENCED
                        with a prefix of its results, and after the release the next job
                        runs whole.
``reset``               Two long jobs on every cluster. ``rst_ni`` falls in the middle of
                        a data read burst with at least 4 reads outstanding and stays low
                        for 16 cycles. An APB read of ``RING_CTRL[0]`` has its setup phase
                        in the first cycle after reset. The lock, ``PDMA_STATUS``,
                        ``PDMA_JOBS``, ``JOB_STATUS``, ``LOG_TAIL`` and every ring's size
                        and control must be at their reset values, and no AXI transfer may
                        take place before the rings are programmed again. Then one job a
                        cluster runs to its end, its log records numbered from 0.
``slots_full``          Chains of 1 cell, ready 10 percent of the cycles, on every
                        cluster. Each data packet can cause 8 results, so two packets in
                        flight reserve all 16 of their cluster's own answer entries in
                        the job event queue, and the staging buffer fills. Clusters 1 to 3 run one job of 800
                        patterns, cluster 0 four jobs of 16, so its next descriptors are
                        read behind the data reads of the others. ``PDMA_STATUS`` is read
                        back to back. At least one sample must show all 32 slots in use,
                        at least one descriptor read must be issued between two samples
                        that both show 32 slots, no R beat may wait for ``r_ready`` (every
                        read has a reserved destination, section 14.3), and every job must
                        end as planned (design review, R4).
``late_log``            Writes answered after 1,500 cycles. The last pattern of a job
                        fails, so its one log write is answered more than 500 cycles after
                        its last shift. The status write must follow that answer, and the
                        next job of the ring must make no data read before the status write
                        is answered. Then the same late log write is answered SLVERR: the
                        job must end ERROR AXI_LOG with all its results, its status written
                        after the error, the ring stopped with interrupt 5, and the job
                        behind it must make no data read until the ring is restarted
                        (design review, R10).
``off_at_reset``        Cluster 3 is switched off and the fabric is reset, so it leaves
                        reset powered off. For 3,000 cycles with no job it must stay ACTIVE
                        with no fence and no fence interrupt. A job posted to it must fence
                        it (``CL_CTRL`` FENCED, cause power alone, interrupt 1) and end
                        FENCED with no result, while a job of cluster 0 ends as planned.
                        After power returns and a release a job runs whole (design review,
                        R8).
``fence_ending``        Cluster 1's chains are held not ready and it gets a job of one
                        pattern on chains of 8 cells, a set-up and two data packets, so
                        every packet is sent and none is credited. Once ``CL_CTRL`` shows
                        the job ending (job state 3, cost 700 in ``JOB_STATUS``) the host
                        fences the cluster. It must become FENCED with cause host and
                        interrupt 1, the job must end FENCED with a prefix of its results,
                        and its cost must be released (``JOB_STATUS`` zero). After the
                        release a job runs whole (``SchedFenceJobEnding_C``).
``fence_power``         Cluster 3 runs a job of 24 patterns on chains ready 30 percent of
                        the cycles. After 40 shifts the host fences it, and power is
                        switched off as the tile's fence rises, while the NI still sinks
                        the job's packets. ``CL_CTRL`` must show FENCED with causes host and
                        power, interrupt 1 is raised and the job ends FENCED with a prefix
                        of its results. A release written with power off must stay pending
                        (``CL_CTRL[2]``) and take effect once power and the repair chain are
                        back, with the causes cleared. The host then fences the idle
                        cluster and power falls while it is FENCED: cause power is added,
                        the state stays, ``FENCE_STATUS`` shows it fenced and no second
                        fence interrupt is raised. After power returns and a release a
                        job runs whole (``SchedPowerFallDraining_C`` and
                        ``SchedPowerFallFenced_C``).
``report_flood``        Cluster 1 floods cache reports while every cluster runs three jobs
                        of 14 patterns on chains of 48 cells. The jobs run first alone and
                        then again beside ten host ``MBIST_RUN`` commands to cluster 1, one
                        per SRAM, each committed when the injection register is free.
                        Every SRAM holds three words of three stuck-at-0 bits in three
                        rows, so each run gives six failing words and one UNREPAIRABLE
                        report. For the first 6,000 cycles of the flood the host reads
                        nothing: exactly 4 runs must reach the SRAM bus (one report in
                        the report entry, two in the cache's queue, and the fourth result
                        held because the queue lacks room for two) and ``CQ_STATUS`` must
                        hold the 28 entries of the model. The host then pops one entry
                        every 200 cycles. The fifth run must reach the bus before the
                        next pop after the first report is popped. Every report must be
                        read in the cache model's order and every answer in its run's
                        order, ``SCHED_STATUS`` must count no message and drop none, and
                        each cluster's jobs, from the enable to the last status write, may
                        take at most 110 percent of their time alone. The jobs must end
                        after the hold and before the last pop.
``answers_<L>``         Cluster 3 runs jobs on chains of ``L`` cells while cluster 1 runs
                        its own jobs on chains of another length (table below). Both rings
                        are enabled together, and both clusters must shift at the same
                        time. About a third of cluster 3's patterns get a capture fault in
                        the chain model and its last pattern an inverted expected bit, and
                        cluster 1's jobs get inverted expected bits. Except at 2,048,
                        cluster 3 then runs a job whose data read of slot 12 is answered
                        DECERR. It must end ERROR AXI_DATA with exactly the results of the
                        window ends in its packets taken. After a restart a whole job
                        follows, whose counts must start again from its first packet, while
                        cluster 1 runs another job. Every packet taken, ``SCAN_RESULT``,
                        end and log record must match the reference, and ``SCHED_STATUS``
                        must count no message. For each job the test prints the entries
                        that the exact counts reserve against the bound
                        ``1 + floor(7 / L)`` and the sum of the counts that the DMA gave
                        (design review, C1).
``random``              Four rounds on every cluster, each with a new read latency (1 to 4,
                        10 to 40 or 60 to 160 cycles), a ready chance of 30 to 100 percent
                        and a budget of 600 to 4,095. Each ring gets 1 to 3 jobs of 1 to
                        10 patterns on chains of 1 to 20 cells (40 to 160 in one cluster
                        of ten), costs up to half the budget and random failures. The
                        last job of a ring may carry the stop bit or a cost above the
                        budget, and the ring is restarted after the round.
======================  ===================================================================

The test list runs ``all`` in both builds (``job_all`` and ``job_all_large``)
and ``random`` at two seeds. It runs ``answers_<L>`` as ``job_answers_3``,
``job_answers_8``, ``job_answers_9`` and ``job_answers_2048``, with the jobs
listed below. Chains are ready 85 to 100 percent of the cycles, and always
at 2,048.

====================  ================  ================  ===================
Test                  Cluster 3, ``N``  Cluster 1, ``L``  Cluster 1, ``N``
====================  ================  ================  ===================
``job_answers_3``     20, 13, 58, 20    9                 40, 40
``job_answers_8``     5, 12, 32, 5      1                 300, 300
``job_answers_9``     6, 9, 30, 6       2                 150, 150
``job_answers_2048``  3                 2                 1,200, 1,200, 1,200
====================  ================  ================  ===================

The third job of cluster 3 is the one ended by the data read error.

``job_one_test_mode`` runs ``one`` with ``+TEST_MODE``, which holds
``test_mode_i`` high from power-up through the fabric reset, with every
assertion of the design enabled.
It passed in the team's simulator in 13,511 cycles, and in Verilator
as well.

5. Readings of the specification
================================

Where the Interface Specification leaves an outcome open, the tests take the
readings listed below.

=====================================  ==============================================================
Case                                   Reading
=====================================  ==============================================================
Error on a status write                The job counts as ended ERROR with cause AXI_STATUS:
                                       ``RING_CTRL`` shows status ERROR, cause 6 and bit 24, the head
                                       advances, interrupt 5 is raised and the ring stops. Whether
                                       the job counts in the ERROR count of ``PDMA_COUNTS`` is not
                                       checked.
Job stopped before its last packet     The cluster's scan host keeps the unfinished run. The next
                                       job's ``SCAN_SETUP`` ends it and is answered COMPL ERROR,
                                       which does not change that job's status (section 10.2).
Record whose log write failed          Not checked. Its sequence number is used, and the next ring
                                       slot follows it.
Reset values of ``LOG_BASE`` and       Not checked. ``PDMA_STATUS[24]`` (log ring full) is not
``LOG_SIZE``                           checked at reset.
Number of AXI errors of a burst        ``PDMA_COUNTS[7:0]`` counts each error beat (section 14.7).
                                       The test accepts a count per beat or per burst.
Power fall while the cluster drains    The drain lasts some tens of cycles, too short to read the
                                       state back at the fall. ``fence_power`` switches power off
                                       as the tile's fence rises, checks that both causes are
                                       recorded, and the cover point ``SchedPowerFallDraining_C``
                                       shows that the scheduler saw the fall in DRAINING.
Power fall while FENCED                Raises no fence interrupt, because bit 1 is raised when a
                                       cluster becomes FENCED.
Jobs admitted while a job is ending    ``JOB_STATUS[20:16]`` is not checked while the job is
                                       ending. Its cost must still be counted.
=====================================  ==============================================================

6. Running
==========

``make test-team ONLY=job_`` runs the tests in the team's simulator and
``make test-verilator ONLY=job_`` in Verilator. The runner builds the
top-level testbench once for each build.

7. Results
==========

The tests were run through the test runner in the team's simulator and in
Verilator, each at the seed of the test list, against the design with the
pattern DMA and the scheduler's job side wired into the hub. The results are
listed below, with the cycles of the Verilator run.

===========================  ======  ========  ==========  ==========
Test                         Build   Cycles    Team sim    Verilator
===========================  ======  ========  ==========  ==========
``job_regs``                 small   7,661     fail        fail
``job_one``                  small   11,670    pass        pass
``job_all``                  small   4,446     pass        pass
``job_all_large``            large   14,799    pass        pass
``job_ring_isolation``       small   6,705     pass        pass
``job_budget``               small   2,856     pass        pass
``job_budget_lower``         small   3,678     pass        pass
``job_malformed``            small   9,827     pass        pass
``job_axi_err_desc``         small   2,496     pass        pass
``job_axi_err_data``         small   2,276     pass        pass
``job_axi_err_log``          small   2,327     pass        pass
``job_axi_err_status``       small   2,250     pass        pass
``job_log_overflow``         small   2,306     pass        pass
``job_fenced``               small   4,292     pass        pass
``job_reset``                small   1,646     pass        pass
``job_random_1``             small   4,923     pass        pass
``job_random_2``             small   17,724    pass        pass
===========================  ======  ========  ==========  ==========

``job_regs`` fails because a write of 768 to ``PROGRESS_TIMEOUT`` is
refused, which section 10.6 of the Interface Specification allows. Every
other check of the test passes.

The most reads outstanding reached 16 in ``job_all`` and ``job_all_large``,
the specification's limit, in the memory model, in ``PDMA_STATUS[12:8]``
and at the pins alike. The fabric reset of ``job_reset`` met 16 reads
outstanding with one beat of the oldest read taken.

Beyond the test list, the team's simulator ran ``random`` at 24 more seeds
and every other test except ``regs`` at 3 more seeds, and all of them
passed. Coverage was not collected.

The job tests, then a testbench of their own, were moved onto the top-level
harness, and the tests of the design review findings were added. Every test
was run again in the team's simulator at the seeds of the test list, on the
8-core machine at a load average of 50 to 95, and every one passed,
``job_regs`` included. The new tests are listed below with the cycles of the
team's simulator.

===========================  ======  ========  ==========  ==========
Test                         Build   Cycles    Team sim    Verilator
===========================  ======  ========  ==========  ==========
``job_slots_full``           small   17,730    pass        pass
``job_late_log``             small   12,619    pass        pass
``job_off_at_reset``         small   5,073     pass        fail
===========================  ======  ========  ==========  ==========

In ``job_slots_full`` 2,451 of 2,888 samples of ``PDMA_STATUS`` showed all
32 staging slots in use, 2 of the 3 descriptor reads made after the first
sample fell between two such samples, and no R beat waited for ``r_ready``.
In ``job_late_log`` the only log write was answered 1,529 cycles after the
job's last shift, the status write followed 4 cycles later and was answered
after 1,500 more, and the next job read its first data 118 cycles after
that.

Verilator ran the 19 tests of the small build with the harness, then a build
of the job tests alone, each at the seed of the test list (546 s of
verilation and 879 s of compilation at that load), and 18 passed.
``job_off_at_reset`` printed its ``PASS`` line, but at 10 ns, inside the
power-up reset and before the test's own steps, the assertion
``CdcReqFieldsStable_A`` of ``hw_access_cdc_tck`` failed from the random
start of seed 120, so the runner fails it. The team's simulator passes it.
The assertions of ``hw_access_cdc_tck`` are now disabled while ``rst_ni`` is
low as well (hw_access host access, section 7), and the Verilator pass of
``make test`` that the Verification Plan records (section 6.6), made after
that change, passed all 250 of its tests, ``job_off_at_reset`` among them.
In Verilator the figures of the two other new tests differed from those
above only by the start state (17,832 and 12,531 cycles, 3 descriptor reads
between full samples). ``job_all_large`` was not run in Verilator.

The fence tests of the scheduler's cover points were added next and run
at the seeds of the test list in both simulators, as listed below with the
cycles of the team's simulator.

===========================  ======  ========  ==========  ==========
Test                         Build   Cycles    Team sim    Verilator
===========================  ======  ========  ==========  ==========
``job_fence_ending``         small   1,639     pass        pass
``job_fence_power``          small   4,531     pass        pass
===========================  ======  ========  ==========  ==========

In Verilator, with coverage on, ``job_fence_ending`` hit
``SchedFenceJobEnding_C`` once, and ``job_fence_power`` hit
``SchedPowerFallDraining_C`` and ``SchedPowerFallFenced_C`` once each. The
counts were read with ``scripts/coverage.py --data`` over the data files of
the two tests alone. In ``job_fence_power`` power went off at cycle 1,070,
as the fence of cluster 3 rose.

The report flood test was added after the cache reports received their
credit. It was run at the seed of the test list in the team's simulator
(``make test-team ONLY='^job_report_flood$'``) and in Verilator
(``make test-verilator ONLY='^job_report_flood$' COVERAGE=0``), and every
other ``job_`` test was run again in the team's simulator
(``make test-team ONLY='^job_'``). All passed, ``job_off_at_reset``
included. The results are listed below.

===========================  ======  ========  ==========  ==========
Test                         Build   Cycles    Team sim    Verilator
===========================  ======  ========  ==========  ==========
``job_report_flood``         small   37,802    pass        pass
===========================  ======  ========  ==========  ==========

Both simulators gave the same figures. With no entry read, the fourth run
reached the SRAM bus 2,158 cycles into the flood, no fifth run followed,
and ``CQ_STATUS`` held 28 entries at the end of the hold. The fifth run
reached the bus 80 cycles after the first report was popped. The host read
the 10 reports and 80 entries in all over 24,540 cycles, and the last job
ended 12,007 cycles after the enable, inside that window. The spans of each
cluster's jobs are listed below.

=======  ============  ==============  =====
Cluster  Alone         Under flood     Ratio
=======  ============  ==============  =====
0        11,589        11,591          100 %
1        11,854        11,856          100 %
2        11,990        11,992          100 %
3        12,005        12,007          100 %
=======  ============  ==============  =====

Cluster 1 is the flooding cluster. Each run adds six ``MBIST_FAIL``, one
``COMPL`` and one report, besides heartbeats, to the controller's inbound
stream, so the sink is far from saturated. The figures show that reports
are kept apart from answers, not a limit of the sink's rate. No planted
fault was run against the test.

The answer count tests were added with the exact counts of the Interface
Specification, section 14.3. They were run at the seeds of the test list in
the team's simulator (``make test-team ONLY='^job_answers_'``) and in
Verilator with coverage (``make test ONLY='^job_answers_' JOBS=2``), and
all four passed in both. Every other ``job_`` test and every ``pdma_`` test
passed again in the team's simulator (``make test-team ONLY='^(job|pdma)_'``).
The results are listed below with the cycles of the Verilator run.

===========================  ======  ========  ==========  ==========
Test                         Build   Cycles    Team sim    Verilator
===========================  ======  ========  ==========  ==========
``job_answers_3``            small   2,847     pass        pass
``job_answers_8``            small   3,253     pass        pass
``job_answers_9``            small   2,621     pass        pass
``job_answers_2048``         small   26,132    pass        pass
===========================  ======  ========  ==========  ==========

No message found its reservation missing in any of them
(``SCHED_STATUS`` read 0), and the offer of every packet taken equalled the
reference's. The entries reserved for the data packets of the whole jobs of
cluster 3, by the exact count against the bound, are listed below. The
tests also print them as entries a packet. They are
the same in both simulators, while the failing patterns differ with each
simulator's random numbers.

=====  ======================  ============  ===========  ==========
``L``  Jobs (``N``)            Data packets  Exact count  Bound
=====  ======================  ============  ===========  ==========
3      20, 13, 20              8, 6, 8       24, 18, 24   24, 18, 24
8      5, 12, 5                6, 13, 6      5, 12, 5     6, 13, 6
9      6, 9, 6                 8, 12, 8      6, 9, 6      8, 12, 8
2,048  3                       1,024         3            1,024
=====  ======================  ============  ===========  ==========

Cluster 1's jobs at ``L`` = 9 reserved 40 entries for 47 packets, against 47
by the bound, and at ``L`` of 1 and 2 the two counts are equal. In the jobs
ended by the data read error, the results received equalled the window ends
in the packets taken (6 results after 7 data packets at ``L`` = 8, 3 after
5 at ``L`` = 9 in Verilator). Before the DMA's exact count was built, the
same tests failed against the design that gave the bound, at every packet
that the reference gives 0, and passed every other check.

A run of cluster 3 at 2,048 cells and three patterns takes 1,024 data
packets and about 26,000 cycles beside cluster 1, and 11 s to 13 s of
processor time in Verilator. At five more seeds (11 to 15) each of the four tests passed
in the team's simulator.
