=============================
Pattern DMA unit testbench
=============================

1. Design
=========

The pattern DMA (hw_pdma) is tested alone by the module-based testbench
``tb_pdma`` in ``dv/pdma``. Its AXI4 master port is connected to the AXI
memory slave model ``hw_axi_mem``, its job, packet and event ports to a
scheduler model in the testbench, and its register window to a register host
that drives ``reg_req_i`` directly. Expected values come from the DMA part of
the reference model (``hw_ref_pdma`` in ``hw_ref_pkg``), which was written
from the Interface Specification (sections 10.2, 10.3 and 14) without reading
the RTL. The answer count of each packet is computed by the testbench itself
(``spec_answers``), from the rule of section 14.3. For ``L`` of 8 or more it
counts the window ends after window 0 among the packet's slice numbers, and
for shorter chains it takes the specification's table.

Every test runs on a fixed seed, starts the unit from random register
contents, carries a cycle watchdog and prints one line, ``PASS <test>`` or
``FAIL <test>: <reason>``. The first failed check ends the run. A test is
named ``pdma_<case>`` for the small build and ``pdma_<case>_large`` for the
large one (``MeshX`` and ``MeshY`` of 4).

2. Testbench
============

2.1 AXI memory model
--------------------

``hw_axi_mem`` in ``dv/bfm`` is the AXI4 slave that the requirements ask
for, and the top-level testbench uses it as well. It keeps a sparse memory
of 16-byte words, so any 32-bit address can be used, and answers in order
with ID 0. The first R beat of a read can be taken at the ``ReadLatency``-th
edge after its AR handshake, and the following beats one a cycle. A write is
applied when its address and its last W beat have both been taken, and its B
answer can be taken ``WriteLatency`` edges later. Each cycle every ready of
the model, and each new R or B beat it offers, is drawn with a chance set by
the test from a generator of its own, so a seed gives the same back-pressure
in both simulators. A valid once raised is held until its handshake.

A burst that touches an address range marked as an error answers the marked
response on every R beat, or on its B answer, and such a write changes
nothing. ``rst_ni`` of the model is ``ARESETn``: while it is low the model
drives every valid and ready low and drops all that is outstanding. Memory
contents and error ranges are kept over a reset. The parameters, controls and
counters are listed below.

========================================  ===================================================
Parameter, task or variable               Use
========================================  ===================================================
``ReadLatency``, ``WriteLatency``         Edges from AR to the first R beat (100), from the
                                          last W beat to B (20)
``Seed``                                  Seed of the back-pressure generator
``write32``, ``read32``, ``write64``,     Memory access from the testbench, little-endian at
``read64``, ``write_byte``,               any byte address
``write_bytes``, ``fill``
``set_read_latency``,                     Latencies at run time
``set_write_latency``
``set_ready_chance``                      Percent of cycles with each ready high and a new R
                                          or B beat offered (100 at start)
``add_error``, ``clear_errors``           Error ranges (2 SLVERR, 3 DECERR) for reads or writes
``reads_outstanding``,                    Reads from AR to last R beat, now and most since the
``reads_outstanding_max``                 last ``clear_counters``
``reads_issued``, ``reads_done``,         Bursts taken and ended
``writes_issued``, ``writes_done``
``error_responses``, ``protocol_errors``  Bursts answered with an error, rule violations
``first_transfer_after_reset_seen``,      First handshake on any channel after reset, and the
``first_transfer_after_reset_cycles``     edges from the release to it (that edge included)
``reads_touching``, ``writes_touching``   Bursts since the last clear that touch an address range
========================================  ===================================================

The model checks the master with the concurrent assertions listed below.

======================  ===============================================================
Assertion               Rule
======================  ===============================================================
``a_reset_quiet``       No valid and no ready of the master while ``rst_ni`` is low
``a_known``             Valids and readies of the master are known outside reset
``a_ar_held``,          A valid stays high, and its payload stable, until its ready
``a_aw_held``,
``a_w_held``
``a_ar_form``,          ID 0, INCR, 16-byte beats, ``cache`` 0b0011, ``prot`` 0
``a_aw_form``
``a_ar_page``,          No burst crosses a 4 KB boundary
``a_aw_page``
``a_read_limit``        At most 16 reads outstanding, counted after each edge
``a_write_limit``       At most 4 writes outstanding, counted after each edge
``a_write_together``    ``aw_valid`` of a new write rises in the cycle in which the
                        ``w_valid`` of its first beat rises
======================  ===============================================================

A write with a beat count other than its ``len`` is counted as a protocol
error as well. A test fails when the model counts any protocol error.

2.2 Scheduler model
-------------------

The scheduler model follows Interface Specification sections 10.2, 10.3 and
14.8. It changes the unit's inputs at the falling edge, from what the unit
shows in that cycle, and observes every handshake at the rising edge.

* A job offered on ``job_valid`` becomes ready. Ready jobs are admitted
  oldest first, one a cycle, while the admitted costs plus the job's own stay
  within the test's budget. A ready job above the budget is ended at once with
  ERROR and cause OVER_BUDGET, and a ready job of a fenced cluster with
  FENCED.
* Packets are chosen round robin over the admitted clusters whose
  ``pkt_valid`` is high, with at most two taken packets not fully streamed,
  and only while the cluster's own 16 answer entries of the job event queue
  hold room for the packet's ``answers``. A choice is taken in the next cycle, and the
  cluster of that take is not chosen in the same cycle. A test can hold
  back one cluster's takes.
  ``flit_ready`` is high with a chance that the test sets.
* When a packet has been streamed whole, the cluster's answers to it come
  back after 2 to 12 cycles (0 to 40 in the random test): one ``SCAN_RESULT``
  for each pattern whose unload window ends in the packet, with the fail bit
  and failing-bit count that the test planned, or a ``COMPL`` of unit SCAN
  with status ERROR where the test asks for it. A test can also have the
  ``SCAN_SETUP`` answered by a ``COMPL`` with status ERROR (a run that was in
  progress ended) or OK.
* A job ends when its last packet has been streamed, or after its
  ``job_stop``, once every taken packet has been streamed and its answers
  queued. The end event then carries OK. A fenced cluster ends its job with
  FENCED once its taken packets are streamed, and the answers not yet
  returned are dropped.

2.3 Reference model
-------------------

``hw_ref_pdma_job`` holds one descriptor (encoded by ``pdma_desc_encode``),
its pattern data, the planned results and the faults planted for it. It gives
the ``pdma_pkt_t`` and every flit of each packet, with the head fields of
section 14.3 and the slices read from its own copy of the data, and the
patterns whose results a packet can return. ``pdma_desc_malformed`` applies
the rules of section 14.2 to the descriptor fields, and ``pdma_desc_spoil``
writes each malformed kind. As the unit takes job events the model counts
the job's results, failing results and first error, and ``pdma_end_status``
gives the end status and cause. ``hw_ref_pdma_log`` places each failing
result in the log ring, with its sequence number and the job's pattern data
address, or drops it when the ring is full. ``hw_ref_pdma_ring`` and ``hw_ref_pdma`` hold the ring and DMA
registers and predict the answer to every register access at a quiet point.

2.4 Checks
----------

The checks made in every test are listed below.

=========================  ====================================================================
Item                       Check
=========================  ====================================================================
Offers                     ``job_valid`` only for the next well-formed descriptor of the ring,
                           after the status write of the job before it has been answered,
                           with its cost, held until admission or end, and low in the cycle
                           after the unit takes the job's end event
Packets                    ``pkt_valid`` only for an admitted job, ``SCAN_SETUP`` offered in
                           the cycle after admission, ``pkt_info`` offered in the cycle before
                           each take equal to the model's with the answer count of
                           ``spec_answers``, none after ``job_stop`` or past the last packet.
                           ``job_stop`` at most once, never with ``pkt_valid``, only while a
                           packet of the job is left to take, and no take in its cycle or
                           later.
Answers                    No packet causes more answers than its count. With ``L`` of 8 or
                           more and every result delivered, each data packet causes exactly
                           its count.
Job events                 Every event taken in the cycle in which it is offered
Flits                      Every flit equal to the model's, packets in the order taken, the
                           head by the second cycle after the take or after the previous tail,
                           then one flit each cycle, stable while ``flit_ready`` is low
AXI reads                  Each read is the next descriptor of a ring in order (1 beat) or
                           the next 64-byte block of a well-formed job (4 beats). None for a
                           malformed descriptor, after the job's end, or raised later than one
                           cycle after a data or log error of the job.
AXI writes                 Each write is the next log record (one beat, all strobes, equal to
                           the model's record) or the status of the ring's oldest unfinished
                           job (one beat at descriptor + 16, strobe 0x00FF, words 4 and 5 as
                           the model ends the job), written only after the job's end event and
                           after every log write of the job has been answered
Descriptors                Words 0 to 3, 6 and 7 unchanged, words 4 and 5 the status, at each
                           quiet point
Registers                  Every DMA register at each quiet point, including reads outstanding
                           and staging slots in use (zero when idle)
Interrupt events           Only bits 4 and 5, one pulse of bit 4 for each job with the
                           interrupt bit that does not end ERROR, one of bit 5 for each job
                           that ends ERROR or whose status write fails
Reset                      Job, packet, flit, event and interrupt outputs low while ``rst_ni``
                           is low, and known outside reset
=========================  ====================================================================

A quiet point waits until no ring has work, the scheduler model holds no
job, the AXI memory has nothing outstanding and nothing has moved for 50
cycles.

2.5 Readings of the specification
---------------------------------

Where the specification leaves an outcome open, the model takes the reading
below.

=======================================  ==============================================================
Case                                     Reading
=======================================  ==============================================================
Which ``COMPL`` is charged to the        The model knows the packet of every answer it returns, and a
``SCAN_SETUP``                           ``COMPL`` with status ERROR charged to the ``SCAN_SETUP``
                                         records no error. The event itself does not name the packet.
Error on a descriptor read               The status ERROR, cause AXI_DESC, is written to the
                                         descriptor, the head advances and the ring stops
Error on a log write                     The record's slot stays taken, so ``LOG_TAIL`` has passed it.
                                         The job with the error has no other failing result.
Log ring full flag with ``LOG_SIZE``     Set
below 2
Answers of a ``SCAN_SETUP``              ``pkt_info.answers`` is 1, the entry that section 10.3 reserves
Staging buffer filled                    Four slots of every admitted cluster in use (``PDMA_STATUS``),
                                         and the reads then outstanding landed, that is 164 cycles
                                         later at a read latency of 100
Record buffer of 8 near full             When a failing result is taken with 7 or more records not yet
                                         on the AW channel, the model cannot tell whether the unit
                                         writes or drops it. It then only checks the form of log
                                         writes until the next quiet point, where records written plus
                                         ``LOG_DROPPED`` must add up to the failing results taken.
=======================================  ==============================================================

Several end causes of one job are not combined in any test, except a
missing result after a ``COMPL`` with status ERROR charged to a data packet
(``end_causes``), which ends with SCAN_ERROR. Writes to read-only registers
must change nothing, but their answer is not compared, and neither is the
value read from ``PDMA_CTRL``. Base registers are written only with their
zero bits clear, and no ring is disabled while a descriptor could already
have been fetched.

3. Tests
========

3.1 Directed tests
------------------

The directed tests are listed below. Each one also runs the checks of
section 2.4 and ends at a quiet point with every register checked.

=====================  ===============================================  ================================================
Test                   Drives                                           Checks, on top of section 2.4
=====================  ===============================================  ================================================
``one_job``            One job with failing results on a random         Status FAIL or OK as planned, one bit-4 pulse
                       cluster
``all_clusters``       One job on every cluster at once, chain          Every job whole; answer counts 8 down to 2
                       lengths 1 to 9                                   below ``L = 8``, exact 0 or 1 at 8 and 9
``many_jobs``          Twelve jobs through a ring of four on ring 0,    Ring order and wrap; the disabled ring ends its
                       two on every other ring, then ring 0 disabled    running job and fetches nothing until enabled
                       while a job runs
``malformed``          Each malformed kind of section 14.2 between      ERROR MALFORMED, no read of its pattern data,
                       two good jobs, then a restart                    the ring stops and goes on after the restart
``end_causes``         Failing results, a missing result, the set-up    FAIL, ERROR with RESULTS, the job whole after
                       answered ERROR and answered OK, a scan error     either set-up answer, SCAN_ERROR and
                       after a data packet, a cost over the budget, a   OVER_BUDGET, the stop bit, no pulse without the
                       second job waiting for budget, the stop bit,     interrupt bit; the second job is not admitted
                       no interrupt                                     while the first holds the budget
``axi_desc_error``     SLVERR on the second descriptor of ring 0        ERROR AXI_DESC, ring 0 stops, other rings end
                       while every other ring runs                      their jobs, ring 0 goes on after the restart
``axi_data_error``     DECERR on the sixth pattern block of a job       ERROR AXI_DATA, no new read for the job, no more
                                                                        than the results of the blocks before it
``take_at_error``      DECERR on the sixth pattern block of a job,      ERROR AXI_DATA, exactly one take after a
                       whose third packet is chosen in the cycle of     withdrawn offer, its packet streamed whole, then
                       the error response and no other                  ``job_stop``; the next job whole after a restart
``axi_log_error``      SLVERR on the write of a job's one failing       ERROR AXI_LOG, restart with a fresh log ring
                       record
``axi_status_error``   SLVERR on a job's status write                   ``RING_CTRL`` bit 24 and the stop, descriptor
                                                                        words 4 and 5 unchanged, cleared by the restart
``log_wrap``           Log ring of 6 records, jobs whose every result   Records, sequence numbers with drops, tail,
                       fails, software moving ``LOG_HEAD``, then        ``LOG_DROPPED``, the full flag, refused head
                       rings of 1 and 0 records and a clear             values, the clear of ``PDMA_CTRL``
``reads_in_flight``    A long job on every cluster, takes held for      Most reads outstanding against 16, and
                       300 cycles, then at link rate                    ``PDMA_STATUS`` against the memory's count
``staging``            Eight clusters (all four in the small build)     Next packet ready after every take once the
                       with 60 full packets each, taken at link rate    staging buffer has filled; no idle link cycle
                                                                        from then while all stream
``fence``              A job held at its fifth packet until its slots   FENCED for the running and the next job, slots
                       fill, then fenced, other rings running           freed, the cluster runs again after release
``fabric_reset``       Three resets in mid-burst (reads outstanding,    Outputs low in reset, nothing outstanding in the
                       R or W beats in flight), a register read in      memory, reset values read in the first cycle,
                       the first cycle after each                       no transfer before a ring is enabled, jobs whole
                                                                        after the reset
``regs``               Reset values, both hosts, writes without the     Refused writes change nothing, ring size range
                       lock, every range rule, writes to read-only      2 to 256, base and size refused while enabled,
                       registers, unmapped and unaligned addresses,     enable with disable refused, tail and log head
                       entries of absent clusters                       range, counts cleared
``answers``            Twelve jobs at ``L`` of 1, 2, 7, 8, 9, 10, 12,   Answer counts of every packet; counts of each
                       15, 16 and 2,048, seven of them with a short     long-chain job adding up to ``N``; the first job
                       last packet; then a job stopped by a data        of the ring after the stop, the fence and the
                       error, a job fenced at its sixth packet and a    reset starting again in window 0; every job
                       fabric reset in mid-job, each followed on its    whole except the stopped (AXI_DATA) and the
                       ring by a job of ``L`` of 8 to 24                fenced one
=====================  ===============================================  ================================================

3.2 Random test
---------------

``random`` writes jobs on every ring (8 a ring in the small build, 4 in the
large one) with ring sizes of 2 to 8, chain lengths of 1 to 20, 1 to 16
patterns, random costs under a budget of 2,500, random interrupt and stop
bits and 0 to 50% failing results. One job in 20 is malformed and one in 20
returns fewer results than patterns. The memory's readies are high 70% of the
time, ``flit_ready`` 80%, and answers come back after 0 to 40 cycles.
Stopped rings are restarted.

4. Results
==========

4.1 Test results
----------------

A test fails on any failed check of the testbench, any failed assertion of
the RTL or the memory model, and any AXI protocol error. The results below
are those that the Pattern DMA document records in section 12. The runs were
made through ``scripts/run_tests.py`` with the DMA's tests, in the team's
simulator and in Verilator, once the refill levels of that document's
section 5.3 were in the unit, and again for all 24 rows once the exact answer
counts of its section 3.4 were in the unit and the testbench.

==============================  ===========  ===========
Test                            Team         Verilator
==============================  ===========  ===========
``pdma_one_job``                pass         pass
``pdma_all_clusters``           pass         pass
``pdma_many_jobs``              pass         pass
``pdma_malformed``              pass         pass
``pdma_end_causes``             pass         pass
``pdma_axi_desc_error``         pass         pass
``pdma_axi_data_error``         pass         pass
``pdma_take_at_error``          pass         pass
``pdma_axi_log_error``          pass         pass
``pdma_axi_status_error``       pass         pass
``pdma_log_wrap``               pass         pass
``pdma_reads_in_flight``        pass         pass
``pdma_staging``                pass         pass
``pdma_fence``                  pass         pass
``pdma_fabric_reset``           pass         pass
``pdma_regs``                   pass         pass
``pdma_random``                 pass         pass
``pdma_answers``                pass         pass
``pdma_all_clusters_large``     pass         pass
``pdma_reads_in_flight_large``  pass         pass
``pdma_staging_large``          pass         pass
``pdma_fence_large``            pass         pass
``pdma_regs_large``             pass         pass
``pdma_random_large``           pass         pass
``pdma_answers_large``          pass         pass
==============================  ===========  ===========

The first runs of the testbench failed every test at its first descriptor
read, which was a burst of 2 beats where Interface Specification section
14.6 gives 1 beat (design review, R13). The failures that remained with that
check left out are listed below with the behaviour of the unit that now
passes them.

==========================  ==============================================  ==============================================
Test                        First failure                                   Unit now
==========================  ==============================================  ==============================================
``pdma_end_causes``         A job whose ``SCAN_SETUP`` was answered by a    A ``COMPL`` ERROR that arrives as the job's
                            ``COMPL`` with status ERROR ended ERROR with    first answer is taken as the set-up's and
                            cause SCAN_ERROR                                leaves the status unchanged (Pattern DMA
                                                                            document, section 3.2)
``pdma_log_wrap``,          An end event was offered and not taken in its   One job event is taken in every cycle, and a
``pdma_random_large``       cycle while 3 log records waited to be written  record that finds its buffer of 8 full is
(Verilator only)                                                            dropped (section 7)
``pdma_staging``            One take of 225 after the staging buffer had    A cluster owed a read for a take is served at
                            filled left no next packet ready                level 2, ahead of the round robin of level 3
                                                                            (section 5.3)
==========================  ==============================================  ==============================================

The Verilator pass of ``make test`` that the Verification Plan records
(section 6.6) passed all 250 of its tests, the ``pdma_`` tests among them.
The staging slot's join in the cycle after its load and the split multiply
of the descriptor check (Pattern DMA document, sections 5.3 and 4.2) came
after that pass, and no run of the ``pdma_`` tests on them is recorded.

4.2 Figures
-----------

The figures below come from ``pdma_reads_in_flight`` and ``pdma_staging`` of
``make test``, in both builds, in the runs of section 4.1, which passed in
both simulators. ``pdma_reads_in_flight`` fails below 16 reads outstanding,
and ``pdma_staging`` fails on any take that leaves no packet ready and on any
idle link cycle in its window.

==================================  ====================================  ==========
Figure                              Measured                              Target
==================================  ====================================  ==========
Most reads outstanding              16 (``reads_in_flight``, small and    16
                                    large)
Next packet ready after a take,     424 of 424 takes (large, 8            All takes
once the staging buffer has filled  clusters), 225 of 225 (small, 4)
Link idle cycles while every        0 (8 clusters and 4 clusters)         0
admitted cluster streams
==================================  ====================================  ==========

4.3 Build
---------

Verilator builds ``tb_pdma`` once for each parameter set. Each build took
about 5 s of verilation and 50 s to 60 s of compilation on the shared
machine. The register accesses, the checked accesses and the quiet-point
steps (settle, register check and the storing of a job's memory image) each
run in a process of their own and are called through a handshake, so no
function of the build exceeds about 5,000 lines of C++. Line and branch
coverage of hw_pdma has not been measured.
