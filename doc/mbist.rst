==================
hw_mbist MBIST
==================

1. Design
=========

hw_mbist tests one SRAM of its cluster at a time over the cluster's SRAM test
bus. It runs March C-, a checkerboard test or a program of up to 16 March
elements, issues one read or write per cycle, compares every read with its
expected word when the data arrives, and reports failing words to the
controller, to its registers and to the redundancy analyser.

A run starts from the one-deep command buffer once the local repair cache
reports on ``repair_ready_i`` that the repair chain holds every repair, and
its ``COMPL`` waits for the same signal, so no run tests an SRAM during or
before a chain load. In turn the MBIST tells the cache on ``run_o`` while a
run drives the test bus, and the cache starts no chain load meanwhile. A
command that waits for the cache longer than a fixed bound is ended with
status BUSY instead of being run. The sequencer holds the
current March element, the next one already fetched, the address and the
operation index, and steps them every cycle, so there is no idle cycle
between operations, addresses or elements. Each operation is registered onto
the test bus together with a probe that carries the read's expected word and
address. The probe travels down a four-stage delay line and is picked at the
stage given by the read latency, in the cycle in which the read data is on
``sram_rdata_i``. The compare takes three stages: sample, difference with
four 8-bit group flags, and the failing-word decision. Each failing word is
counted, passed to the redundancy analyser and, for the first 8 of a run,
written to the log, which also serves as the queue of ``MBIST_FAIL`` reports.

The unit is split into the modules listed below.

===================  ==============================================================
Module               Contents
===================  ==============================================================
``hw_mbist``         Command buffer, run control, fail count and log, heartbeat,
                     message register, registers, analyser outputs
``hw_mbist_seq``     Element fetch, address and operation sequencer, test bus
                     register
``hw_mbist_cmp``     Read latency delay line and compare pipeline
``hw_mbist_pkg``     Element and probe types, built-in programs, backgrounds
===================  ==============================================================

2. Ports
========

The ports of hw_mbist are listed below. All are synchronous to ``clk_i``.

=====================  ====  ====================  ===============================================
Port                   Dir   Type                  Description
=====================  ====  ====================  ===============================================
``clk_i``              in    logic                 Fabric clock
``rst_ni``             in    logic                 Reset, asynchronous assert
``cmd_valid_i``        in    logic                 Command from the network interface
``cmd_ready_o``        out   logic                 Command buffer free, from a flop
``cmd_i``              in    ``cmd_t``             Command
``msg_valid_o``        out   logic                 Message to the controller
``msg_ready_i``        in    logic                 Message taken
``msg_o``              out   ``msg_t``             ``MBIST_FAIL``, ``COMPL`` or ``HEARTBEAT``
``reg_req_i``          in    ``reg_req_t``         Cluster register bus, unit 2 on ``addr[11:8]``
``reg_rsp_o``          out   ``reg_rsp_t``         Answer in the cycle after the request
``abort_i``            in    logic                 Ends the run while high
``pwr_ok_i``           in    logic                 Synchronized cluster power good
``sram_req_o``         out   ``sram_req_t``        SRAM test bus, from flops
``sram_rdata_i``       in    logic [31:0]          Read data, ``L`` cycles after the read
``bira_start_o``       out   logic                 One-cycle pulse when a run starts
``bira_sram_o``        out   logic [5:0]           SRAM of the current or last run
``bira_fail_valid_o``  out   logic                 One-cycle pulse per failing word, in order
``bira_fail_o``        out   ``fail_word_t``       SRAM, row, column and failing bits
``bira_end_o``         out   logic                 One-cycle pulse when a run ends
``bira_usable_o``      out   logic                 With ``bira_end_o``: the run's result is usable
``repair_ready_i``     in    logic                 LRC chain loaded and no repair in progress
``run_o``              out   logic                 A run drives the test bus, from flops
=====================  ====  ====================  ===============================================

3. Operation
============

3.1 Programs
------------

An ``MBIST_RUN`` selects the SRAM, the geometry (``2^row_bits`` rows and
``2^col_bits`` words a row), the read latency ``L = latency_m1 + 1`` and the
algorithm. Algorithms 0 and 1 run the built-in March C- and checkerboard
programs, and algorithm 2 runs ``MBIST_PROGRAM[0]`` to ``[15]`` up to the
first element whose ``valid`` bit is low. Every element visits all addresses
``row * cols + col`` upwards or downwards and performs its ``ops_m1 + 1``
operations at each address before moving on. Operation fields above
``ops_m1`` and element bits [1:0] are ignored.

The written word and the expected word of a read follow the element's
background. Data 0 of bit ``b`` of word ``(row, col)`` is 0 for solid,
``row[0] ^ col[0] ^ b[0]`` for checkerboard, ``row[0]`` for row stripe and
``col[0] ^ b[0]`` for column stripe, and data 1 is its inverse.

A run has ``rows * cols`` times the sum of the operation counts of its
elements operations, issued on consecutive cycles.

3.2 Test bus timing
-------------------

``sram_req_o`` is driven from flops. ``test_en`` rises with the first
operation of a run and falls when the run ends, and ``req`` is high exactly
in the cycles of the run's operations. A run that starts with ``abort_i``
high or ``pwr_ok_i`` low issues no operation and leaves ``test_en`` low.
``run_o`` is the OR of ``test_en`` on the bus and of its flop one stage
earlier, so it is high from edge ``s`` to edge ``m + 8`` for a run that
issues operations. The wait for ``repair_ready_i`` begins in the cycle that
ends at ``m + 8``, while ``run_o`` is still high, so a chain load requested
at edge ``m + 8`` is held by the run but does not hold the ``COMPL`` when
``repair_ready_i`` is high in that cycle. ``wdata`` is zero for reads. The
timing of a run is given below. A signal high from edge ``e`` is high in the
cycle that follows ``e``.

============================================  =====================================
Event                                         Edge
============================================  =====================================
Command taken into the buffer                 ``c``
Run started                                   ``s``, ``c + 1`` when not waiting
``bira_start_o`` high                         from ``s``, one cycle
First operation and ``test_en`` on the bus    from ``s + 1``
Read sampled by the SRAM                      ``n``
Read data sampled from ``sram_rdata_i``       ``n + L``
Failing word on ``bira_fail_o``               from ``n + L + 2``, one cycle
Data of the run's last read sampled           ``m``
``bira_end_o`` high                           from ``m + 7``, one cycle
``test_en`` low                               from ``m + 8``
First edge after ``m + 7`` that ends a cycle  ``r``, or ``m + 7`` for a run that
with ``repair_ready_i`` high                  ends ABORTED
``COMPL`` on ``msg_o`` (earliest)             from ``r + 1``
First ``HEARTBEAT`` on ``msg_o`` (earliest)   from ``s + 513``
``run_o`` high                                from ``s`` to ``m + 8``
============================================  =====================================

3.3 Failing words and reports
-----------------------------

A read whose data differs from its expected word in any bit is a failing
word. Every failing word is passed on ``bira_fail_o`` and counted. The first
8 of a run are written to ``MBIST_LOG`` and sent as ``MBIST_FAIL`` with the
run's tag, ``mbist_fail_fields_t`` in the head and the failing bits (read
data xor expected) in tail bits [31:0]. The log entries are the report
queue, so a report is never dropped and the sequence never stalls for
``msg_ready_i``. Messages are sent in this order of priority: a heartbeat,
reports, then the ``COMPL``, which always follows the last report.

3.4 Heartbeat
-------------

A ``HEARTBEAT`` with ``fields[1:0] = UNIT_MBIST``, the other field bits zero
and tag zero falls due after every 512 counted cycles. A run counts every
cycle in which its command waits, the start cycle after a wait, and every
cycle from edge ``s`` of section 3.2 to edge ``r``, whether or not the
sequence is issuing. The count restarts at the start of a run that did not
wait and in the first waiting cycle of one that did. The first heartbeat of
a run that did not wait therefore falls due at edge ``s + 512``. A
refused command starts no run and causes no heartbeat.

A heartbeat that falls due is loaded into the message register as soon as
the register is free, ahead of any waiting report. Because it also goes
ahead of the ``COMPL``, every heartbeat of a run is sent before the run's
``COMPL``, and none is sent between runs. At most one heartbeat waits.

3.5 End of a run
----------------

The sequence stops at once when ``abort_i`` is high or ``pwr_ok_i`` is low.
Once no read is left in flight, which is two cycles after the last read
data was sampled, the run is held for 4 cycles, because
``pwr_ok_i`` is synchronized and a fall can trail the last reads. The status
is then decided as below and ``bira_end_o`` pulses. The ``COMPL`` follows
the remaining reports. Unless the status is ABORTED, it also waits for the
first cycle after that edge in which
``repair_ready_i`` is high, or ``abort_i`` is high or ``pwr_ok_i`` low, which
end the wait without changing the status. The analysis of the run and any
chain load that its repair causes therefore end before the ``COMPL``. The ``COMPL`` carries ``unit = UNIT_MBIST``, the
command's tag and, in ``info``, the failing-word count saturated at 65,535.

=====================================================  ========  ===================
Condition                                              Status    ``bira_usable_o``
=====================================================  ========  ===================
``abort_i`` high or ``pwr_ok_i`` low in any cycle      ABORTED   0
from the start to the end of the hold
Otherwise, one or more failing words                   FAIL      1
Otherwise                                              OK        1
=====================================================  ========  ===================

A command is refused with a ``COMPL`` of status ERROR and ``info = 0``, and
without analyser pulses, in the cases below.

* Its type is not ``MBIST_RUN``.
* ``row_bits`` is above 10.
* ``row_bits`` and ``col_bits`` are both zero (a one-word memory).
* ``algo`` is 3.
* ``algo`` is 2 and ``MBIST_PROGRAM[0]`` is not valid.

The SRAM number is not checked against the build, so a run on an SRAM that
the cluster does not have reads back whatever the cluster returns.

A command that is not refused waits in the buffer while ``repair_ready_i``
is low, and starts its run in the first cycle in which it is high. The
MBIST is busy meanwhile, so its program cannot be written. A cycle with
``abort_i`` high or ``pwr_ok_i`` low starts the run at once instead.

The wait is bounded by the heartbeat count of section 3.4. A command that
still waits in the cycle in which the 64th heartbeat of its wait falls due,
32,768 cycles after its first waiting cycle, is taken from the buffer
without a run. It ends with a ``COMPL`` of status BUSY and ``info = 0``,
which follows that heartbeat, without analyser pulses, and the status of
the last command becomes BUSY. A cycle with ``repair_ready_i`` high,
``abort_i`` high or ``pwr_ok_i`` low ends the wait as above, also when it
is the cycle of the 64th heartbeat. The command is then not waiting in
that cycle, so it starts its run and the heartbeat counts as the run's.

The wait after the hold has no bound of its own, because every state that
holds ``repair_ready_i`` low after a run ends by itself, except for the
waits of the cache's report queue listed below. A host ends each by reading
the cluster's earlier report from the completion queue.

* A result whose report finds no room waits in the BIRA.
* An expiry at the retry limit whose RETRY_LIMIT report finds no room
  waits, and the retry-limit exception of ``repair_ready_i`` begins only
  with that report. The allocator's answer also ends this wait.

The command buffer keeps taking commands while ``abort_i`` is high, so the
network interface can hand over a command that it decided on before a fence
started. Such a command starts a run that issues no operation and ends
ABORTED after the hold, with ``bira_start_o`` and ``bira_end_o`` pulsed and
``bira_usable_o`` low.

4. Registers
============

The registers of the MBIST are listed below. Addresses are offsets in the
MBIST's window (``0x200``). The unit is busy while a run is in progress or a
command waits in its buffer. A write to ``MBIST_PROGRAM`` while busy, a write
to any other register, an unaligned address and an unlisted address are
answered with ``error`` and change nothing. A run clears the count and the
log when it starts.

==============  ======================  ==========================================================
Offset          Name                    Contents
==============  ======================  ==========================================================
``0x00``        ``MBIST_STATUS``        [0] busy. [3:1] status of the last command, OK after
                                        reset
``0x04``        ``MBIST_FAILS``         [19:0] failing words in the current or last run
``0x40+4i``     ``MBIST_PROGRAM[i]``    [15:0] March element ``i``, zero after reset
``0x80+8i``     ``MBIST_LOG[i]``        Word 0: ``mbist_fail_fields_t``. Word 1 (``0x84+8i``):
                                        failing bits. Zero for an entry not written in this run
==============  ======================  ==========================================================

The fail count does not saturate. A run has at most 16 elements of 4 reads
over 8,192 words, which is below 2^20.

5. Assertions
=============

Every module carries concurrent assertions. They check the valid and ready
handshakes of the command and message ports, that the command buffer is
written only while empty, that every operation lies inside the programmed
geometry and on the run's SRAM with ``test_en`` high, that a running
sequence issues an operation in every cycle, that the operation index stays
inside its element, that the read latency is stable while reads are in
flight, that a run starts only with ``repair_ready_i`` high, ``abort_i``
high or ``pwr_ok_i`` low, that a ``COMPL`` of a run is loaded only after such
a cycle that follows ``bira_end_o``, that reports never outnumber the log and precede the ``COMPL``, that
``MBIST_PROGRAM`` is written only while idle, that ``bira_usable_o`` is
high only with ``bira_end_o``, that ``run_o`` is high whenever an operation
is issued or the bus's ``test_en`` is high, that a run started under
``abort_i`` or low power never raises ``test_en``, and that a command ends
BUSY only after 64 heartbeats of waiting and without a run.

The heartbeat assertions are listed below. ``MbistBeatPeriod_A`` compares the
heartbeats due in the current run with the run's cycles counted by a
separate 32-bit counter, which is left out of synthesis.

===========================  ===================================================
Assertion                    Property
===========================  ===================================================
``MbistBeatPeriod_A``        Heartbeats due in a run equal its counted cycles
                             divided by 512, rounded down
``MbistBeatInRun_A``         A heartbeat falls due only in a run or its wait
``MbistBeatWhenFree_A``      A waiting heartbeat is loaded whenever the message
                             register is free
``MbistBeatBeforeCompl_A``   No ``COMPL`` is loaded while a heartbeat waits
``MbistBeatMessage_A``       A heartbeat carries no data
``MbistBeatFields_A``        A heartbeat names ``UNIT_MBIST`` and has tag zero
===========================  ===================================================

6. Implementation
=================

The element fetch is a 16-to-1 multiplexer read one element ahead, so the
change of element costs no cycle. The 32-bit compare is split into an xor
with 8-bit group reductions and a final 4-bit reduction. ``make synth-tile``
synthesizes the unit alone for the slow ASAP7 corner at 2.78 ns, with 500 ps
of delay on every input and output, and met the clock with 1,287 ps of worst
setup slack in 4,686 cells, 1,179 of them registers. The assertion counters are not
synthesized. These figures were measured before the wait bound and ``run_o``
were added, and were not measured again.
