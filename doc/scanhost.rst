=====================
hw_scanhost scan host
=====================

1. Design
=========

hw_scanhost takes the SCAN packets of its cluster from the network interface,
shifts their slices into the cluster's 16 scan chains, pulses capture between
patterns and compares the unloaded responses with the expected values under
mask. It answers with one ``SCAN_RESULT`` per pattern, keeps counts and a log
of the first 8 failing patterns, and reports each packet as processed. The
end-to-end credit of a packet whose last slice ends a window travels in that
window's result. For any other packet the scan host pulses a release, and
the network interface returns the credit.

Flits enter a two-entry input queue, so ``scan_ready_o`` comes from a flop.
The unpacker decodes the head of each packet and turns every slice of a
running scan into a shift, which it places in an issue register that drives
the scan port. A shift or capture stays offered until the cluster takes it
with ``scan_rsp_i.ready``. The issue register is refilled in the cycle it is
taken, so the port shifts once per cycle while slices and ``ready`` are
there. The response seen at a shift edge enters a three-stage compare
pipeline (sample, masked difference, two 8-bit population counts with the
first failing chain). Its output adds the counts to the window total, and at
the end of a window the result is written into an 8-entry event queue. Results, completions and
packet ends leave the queue in order through a message register.

The unit is split into the modules listed below.

=======================  ==========================================================
Module                   Contents
=======================  ==========================================================
``hw_scanhost``          Input queue, event queue, heartbeat, message register,
                         registers
``hw_scanhost_issue``    Packet unpacker, run and window counters, issue register,
                         scan port
``hw_scanhost_cmp``      Compare pipeline, window totals, counts, failing-pattern log
``hw_scanhost_pkg``      Issue, event and log entry types
=======================  ==========================================================

2. Ports
========

The ports of hw_scanhost are listed below. All are synchronous to ``clk_i``.

==================  ====  ================  ===================================================
Port                Dir   Type              Description
==================  ====  ================  ===================================================
``clk_i``           in    logic             Fabric clock
``rst_ni``          in    logic             Reset, asynchronous assert
``scan_valid_i``    in    logic             SCAN flit from the network interface
``scan_ready_o``    out   logic             Flit taken, from a flop
``scan_flit_i``     in    ``pkt_flit_t``    Whole packets in arrival order
``scan_release_o``  out   logic             One-cycle pulse per SCAN packet processed whose
                                            credit no result carries (section 3.4)
``msg_valid_o``     out   logic             Message to the controller
``msg_ready_i``     in    logic             Message taken
``msg_o``           out   ``msg_t``         ``SCAN_RESULT``, ``COMPL`` or ``HEARTBEAT``
``reg_req_i``       in    ``reg_req_t``     Cluster register bus, unit 1 on ``addr[11:8]``
``reg_rsp_o``       out   ``reg_rsp_t``     Answer in the cycle after the request
``abort_i``         in    logic             Ends the run while high
``scan_req_o``      out   ``scan_req_t``    Shift, capture and stimulus bits
``scan_rsp_i``      in    ``scan_rsp_t``    Ready and the last cell of each chain
==================  ====  ================  ===================================================

3. Operation
============

3.1 Runs and windows
--------------------

A ``SCAN_SETUP`` starts a run of ``N`` patterns on chains of length ``L``.
The run takes ``(N+1) * L`` slices, counted in windows of ``L``. Slice ``j``
of window ``k`` shifts in the stimulus for cell ``L-1-j`` of pattern ``k`` and
compares the bit that leaves cell ``L-1-j``, which belongs to pattern
``k-1``. Window 0 compares nothing. After the last shift of every window
``k < N`` a capture is offered before the first shift of window ``k+1``. The
run ends when the last slice of window ``N`` has been shifted, and a slice
after that is dropped.

A set-up is applied only once every shift of the previous run has left the
compare pipeline, so every result carries the tag of the set-up of its own
run. This costs at most five cycles per set-up.

3.2 Scan port timing
--------------------

``scan_req_o.shift`` and ``scan_req_o.capture`` come from the issue register
and are never high together. ``scan_req_o.data`` carries the stimulus while
``shift`` is high and is zero otherwise. A shift or capture takes place at
an edge where it is offered and ``scan_rsp_i.ready`` is high, and the next
one can be offered from that edge on. The cycle counts from a flit to the
port and from a shift to its result are given below. A signal high from edge
``e`` is high in the cycle that follows ``e``.

=============================================  ================================
Event                                          Edge
=============================================  ================================
Slice flit taken on ``scan_flit_i``            ``f``
Shift offered on ``scan_req_o`` (earliest)     from ``f + 1``
Shift taken, response sampled                  ``s``
Result of a window ending at that shift        written to the queue at ``s + 3``
``msg_valid_o`` of that result (earliest)      from ``s + 4``
``HEARTBEAT`` on ``msg_o`` (earliest) for a    from ``s + 1``
run's 512th shift, taken at ``s``
Packet's last message, a ``COMPL``, taken      ``a``
``scan_release_o`` high                        from ``a``, one cycle
=============================================  ================================

Each head flit takes one cycle, and a capture takes one port cycle between
windows, so a stream of full 9-flit packets at one flit per cycle gives 8
shifts in 9 cycles.

3.3 Compare and results
-----------------------

A bit fails when its response differs from the expected value and its mask
bit is one. The failing bits of a window are added up and saturate at 4,095.
The first failing chain of a pattern is the lowest-numbered failing chain of
the first slice, in shift order, that has a failing bit, and its cell is
``L-1-j`` for that slice ``j``.

After the last shift of window ``k >= 1`` the result for pattern ``k-1`` is
sent as ``SCAN_RESULT`` with the tag of the run's ``SCAN_SETUP``, its fail
flag, its failing-bit count and the pattern index. Its ``credit`` field is
set when that shift is the last slice of its packet and clear otherwise
(section 3.4). A failing pattern is written to the log while the log holds
fewer than 8 entries.

3.4 Messages and packet release
-------------------------------

Every message a packet causes, and the end of the packet, pass through the
event queue in order. How the end of a packet is reported depends on the
packet's last event, as listed below.

=================================================  ================================================
Last event of the packet                           Report of its end
=================================================  ================================================
Result of a window that ends at the packet's last  ``credit`` set in that ``SCAN_RESULT``, no
slice                                              pulse on ``scan_release_o``
``COMPL``                                          ``scan_release_o`` pulse after the ``COMPL`` is
                                                   taken on ``msg_o``
No message (the last slice ends no window          ``scan_release_o`` pulse once every earlier
``k >= 1``, or the packet causes no answer)        message has been taken
=================================================  ================================================

Every other ``SCAN_RESULT`` has ``credit`` clear, so each packet is reported
exactly once. The network interface returns a released packet's credit in a
``CREDIT`` message (Interface Specification, section 7). The queue is never
overrun, because a slice is issued only while the queue has room for an
event from every shift still in flight.

3.5 Heartbeat
-------------

A ``HEARTBEAT`` with ``fields[1:0] = UNIT_SCAN``, the other field bits zero
and tag zero falls due at every 512th shift of a run. The count restarts at
each ``SCAN_SETUP`` that is applied, and only shifts taken by the cluster
count, not captures. A cluster that holds ``ready`` low therefore stops the
heartbeats, and the scheduler's progress timer can fence it. Outside a run
nothing is shifted, so no heartbeat falls due.

A heartbeat that falls due takes the message register as soon as the
register is free, ahead of the event queue. It does not move a packet's
release ahead of the packet's last message, because a release waits for that
message to be taken. At most one heartbeat waits. Should the register be
held for another 512 shifts, the two are sent as one.

3.6 Errors and abort
--------------------

The cases that end in a ``COMPL`` from the scan host are listed below. The
``COMPL`` carries ``unit = UNIT_SCAN``, ``info = 0`` and the tag of the
packet that caused it, and it is the last message of its packet.

==================================================  ================================================
Case                                                Outcome
==================================================  ================================================
``SCAN_SETUP`` while a run is in progress           Old run ends, new run starts, ``COMPL`` ERROR
``SCAN_SETUP`` with ``N = 0``                       No run, ``COMPL`` ERROR
``SCAN_SETUP`` while ``abort_i`` is high            No run, ``COMPL`` ABORTED
``SCAN_DATA`` outside a run                         Slices dropped, ``COMPL`` ERROR
``SCAN_DATA`` with slices past the run's end        Extra slices dropped, ``COMPL`` ERROR
Any other message type on the SCAN stream           Packet dropped, ``COMPL`` ERROR
==================================================  ================================================

While ``abort_i`` is high the run ends, the offered shift or capture is
withdrawn in the same cycle and the port stays idle. Shifts that were already
taken are compared and their results are sent. The rest of the packet in
progress is consumed without an answer and the packet is released. A
``SCAN_DATA`` packet that starts after the abort is outside a run. The counts
and the log keep their values until the next ``SCAN_SETUP``. Packets are
taken and released while ``abort_i`` is high without waiting for
``scan_rsp_i.ready``, so every SCAN credit of a fenced cluster returns.

A ``SCAN_SETUP`` longer than one flit has its extra flits dropped without an
answer. A ``SCAN_DATA`` packet of one flit carries no slice and is released
without an answer inside a run.

4. Registers
============

The registers of the scan host are listed below. Addresses are offsets in
the scan host's window (``0x100``). Every register is read-only, and a write,
an unaligned address or an unlisted address is answered with ``error``.
``SCAN_SETUP`` clears the counts and the log.

============  ==================  =============================================================
Offset        Name                Contents
============  ==================  =============================================================
``0x00``      ``SCAN_STATUS``     [0] busy, a run is in progress. [1] waiting, busy with no
                                  slice at the input and no capture due
``0x04``      ``SCAN_PATTERNS``   [15:0] results sent in the current or last run
``0x08``      ``SCAN_FAILS``      [15:0] failing patterns in the current or last run
``0x40+8i``   ``SCAN_LOG[i]``     Word 0: [15:0] pattern, [19:16] first failing chain,
                                  [30:20] its cell. Word 1 (``0x44+8i``): [11:0] failing bits.
                                  Zero for an entry not written in this run
============  ==================  =============================================================

5. Assertions
=============

Every module carries concurrent assertions. They check the valid and ready
handshakes of the flit input and of ``msg_o``, that shift and capture are
never high together and the port is idle during an abort, that an offered
shift or capture is held until taken, that the window counters stay within
the run, that a set-up is applied only to a drained pipeline, that the event
queue is never pushed from two sources or while full, that
``scan_release_o`` never precedes the acceptance of its packet's last
message, and that the end of each packet is reported either by a result's
``credit`` field or by a release, never both (``ScanCreditInResult_A``).

The heartbeat assertions are listed below. ``ScanBeatPeriod_A`` compares the
heartbeats due in the current run with shifts counted at the scan port by a
separate 32-bit counter, which is left out of synthesis.

=========================  =====================================================
Assertion                  Property
=========================  =====================================================
``ScanBeatPeriod_A``       Heartbeats due in a run equal its shifts divided by
                           512, rounded down
``ScanNoShiftAtStart_A``   No shift is taken in the cycle a run starts
``ScanBeatWhenFree_A``     A waiting heartbeat is loaded whenever the message
                           register is free
``ScanBeatMessage_A``      A heartbeat ends no packet
``ScanBeatFields_A``       A heartbeat names ``UNIT_SCAN`` and has tag zero
=========================  =====================================================

6. Implementation
=================

The longest logic paths are the 16-bit masked compare and the population
count, which are split over two pipeline stages, and the set-up decode into
the event queue. Synthesis of the unit alone for the slow ASAP7 corner at
2.78 ns, with 500 ps of delay on every input and output, met the clock with
an estimated 1,067 ps of slack in about 4,700 cells, 1,249 of them registers.
The assertion counters are not synthesized.
