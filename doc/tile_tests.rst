=====================
Tile unit testbenches
=====================

1. Design
=========

The scan host, the MBIST and the network interface each have a module-based
testbench in ``dv/tile``. Every testbench drives its unit through the ports
given in the Interface Specification and the unit documents, and takes its
expected values from the transaction-level reference model (``hw_ref_pkg``)
or from its own model of the specification, never from the design. The
cluster side is modelled in ``dv/models`` by SRAMs with defects and repair
registers, sixteen scan chains with a capture function, and a power switch.

A testbench prints one line, ``PASS <test>`` or ``FAIL <test>: <reason>``,
and ends. The first failed check calls ``$error`` and ends the run, so a
test passes only when it prints ``PASS`` and the simulator exits with zero.
A cycle watchdog fails a test that stops making progress. The seed is given
as ``+seed=N``. A testbench runs its default sequence, or the one named by
``+TEST=heartbeat`` (scan host and MBIST), ``+TEST=gate`` and
``+TEST=wait_edge`` (MBIST), or ``+TEST=fence`` and
``+TEST=fence_midpacket`` (network interface).

2. Cluster models
=================

2.1 Cluster model
-----------------

``hw_cluster_model`` holds ``Srams`` SRAM cell arrays on one test bus, the
wrappers' repair registers as one chain in SRAM order and the scan chains.
Every SRAM of the build has its cells, in the unit tests and at the top
level alike. Its ports are listed below.

====================  ====  ==========================  ==========================================
Port                  Dir   Type                        Description
====================  ====  ==========================  ==========================================
``clk_i``             in    logic                       Fabric clock
``pwr_i``             in    logic                       Power switch of the cluster
``scan_req_i``        in    ``scan_req_t``              Scan port
``scan_rsp_o``        out   ``scan_rsp_t``              Ready and last cells of the chains
``sram_req_i``        in    ``sram_req_t``              SRAM test bus
``sram_rdata_o``      out   logic [31:0]                Read data after the programmed latency
``repair_req_i``      in    ``repair_req_t``            Repair chain shift, data and update
``repair_data_o``     out   logic                       Repair chain return
``repair_active_o``   out   ``repair_word_t`` [Srams]   Active repair word of each wrapper
====================  ====  ==========================  ==========================================

The testbench sets the geometry of each SRAM, the read latency of the
cluster and the defects with the tasks ``set_geometry``, ``set_latency``,
``add_defect`` and ``clear_defects``. These must be called after time zero.
Read data in a cycle without a returning read is random, so a sample at the
wrong edge miscompares. A request without ``test_en`` and a request to a
missing SRAM are reported as errors. So is a chain update after any number of
shifts other than the chain length (``Srams`` times 40), and a shift and an
update in one cycle. ``forget_partial`` starts the count afresh after a
fabric reset, which ends a load without a loss of power.

When ``pwr_i`` falls, every output is held at zero, the SRAM contents become
random, the repair registers clear at the next edge and the chains are
refilled with random bits.

2.2 SRAM model
--------------

The class ``hw_sram_cells`` (``hw_sram_pkg``) stores 1,024 rows of 8 words
of 32 bits, two spare rows and two spare columns. A main word takes a random
value at its first access after power-up. The cluster model returns a read
at edge ``n`` for the sample at edge ``n + L``. The defect kinds are listed below. Each names one main-array
cell by row, column and bit.

==================  ============================================================
Kind                Behaviour
==================  ============================================================
``DEFECT_SA0``      The cell always reads 0
``DEFECT_SA1``      The cell always reads 1
``DEFECT_NO_RISE``  A write of 1 to the cell while it holds 0 leaves 0
``DEFECT_NO_FALL``  A write of 0 to the cell while it holds 1 leaves 1
``DEFECT_CF``       An event on an aggressor cell inverts the victim or forces
                    it to 0 or 1
==================  ============================================================

A coupling fault fires on a rise, a fall, any change or any write of the
aggressor cell as the cell reads, and acts after the whole word has been
written. The first stuck-at entry of a cell wins. Every cell named by a
defect, victim or aggressor, is set to 0 when the defect list changes and at
power-up, so that a March run starting with a write has one outcome.

The active repair word (``repair_word_t``) is applied on every access. An
enabled spare row serves the whole row. Otherwise each enabled spare column
serves bit ``col[7:3]`` of word column ``col[2:0]`` in every row. Spare
cells have no defects, and a write that goes to a spare cell does not touch
the main cell, so it fires no coupling fault. Each wrapper shifts its 40-bit
register towards the most significant bit, so the word of the last SRAM is
shifted first, most significant bit first, and an update copies every shift
register to the active register.

2.3 Scan chain model
--------------------

``hw_scan_chain_model`` holds 16 chains of a length set by ``set_length``
(1 to 2,048). A shift or capture takes place only at an edge with ``ready``
high. Ready is drawn each cycle with the probability set by ``set_ready``
and can be held low. The last cells are shown from a flop, so the unit
samples the value from before the edge.

A capture loads cell ``i`` of chain ``k`` with
``~s[k][i] ^ (s[k+1][i] & s[k][i+1])``, where ``s`` is the state before the
capture and both indices wrap. ``add_fault`` flips the captured bit of one
chain and cell in one capture, counted from ``set_length``.

3. Reference model
==================

``hw_ref_scan`` builds the ``SCAN_SETUP`` and ``SCAN_DATA`` payloads of a
run from random stimulus and masks, with 1 to 8 slices a packet, and
computes for each pattern the expected ``SCAN_RESULT``, the failing
patterns and the log entries. The first failing chain and cell are those
of the first failing slice in shift order, lowest chain first. Window 0
carries random expected values and masks, and window ``N`` random stimulus,
which the scan host must ignore.

``hw_ref_march`` runs March C-, checkerboard or a programmed element list
over a bit-level behavioural SRAM with the same defect and repair rules,
written apart from the SRAM model. It returns every failing word in read
order, the operation count and the ``COMPL`` status and count. A run that
reads a cell that was never written is flagged, and the testbench refuses
it.

4. Test plan
============

4.1 Scan host
-------------

The cases of ``tb_scanhost`` are listed below. Every ``SCAN_RESULT`` is
checked against ``hw_ref_scan`` with its ``credit`` field, and the message
handshake on every cycle. Every packet handed over must be credited exactly
once and in order, after all its answers. A packet whose last slice ends a
window is credited by that window's result, and any other packet by a pulse
on ``scan_release_o``. A credit of the wrong kind, a credit for a packet not
yet taken whole, and a missing or extra credit fail the test. Under abort the
``credit`` field is not checked and only the credits are counted. Each test
must see credits of both kinds.

A monitor counts the shifts and captures taken at the scan port. Heartbeat
``k`` of a run may be offered only once the run has had ``512 * k`` shifts,
so a capture never counts. While the testbench knows where each run ends,
every heartbeat is matched to its 512th shift and must be offered within 16
cycles of it whenever messages are taken at once, and every heartbeat due
in a run must have been sent when the run is checked. In the other cases
the heartbeats seen since reset may not exceed the shifts divided by 512.

==============================  ============================================================
Case                            Checks
==============================  ============================================================
Chains of 1, 5, 37 and 2,048    Results, shift and capture counts, ``SCAN_PATTERNS``,
cells and random lengths        ``SCAN_FAILS`` and the 8 log entries, 12 heartbeats in the
                                run of 6,144 shifts
Planted response faults         Fail flag, failing-bit count and log, masked faults pass
Backpressure                    Random flit valid, chain ready and ``msg_ready_i``
Waiting for data                ``SCAN_STATUS`` reads busy and waiting
``SCAN_DATA`` outside a run     ``COMPL`` ERROR, no shift, release
Slices past the end             Run completes, one ``COMPL`` ERROR for the packet
Set-up in mid-run               Old run's finished results, ``COMPL`` ERROR, new run
Set-up with N = 0, foreign      ``COMPL`` ERROR, ERROR and ABORTED
type, set-up under abort
Two-flit set-up, head-only      Run completes with no extra answer
data packet
Abort in mid-run                Every packet credited, idle status, a clean run after
Abort with chains not ready     Every packet taken and credited under abort with ``ready``
                                held low, no shift or capture
Reset under traffic             Register read in the first cycle after reset, a clean run
Packet offered in reset         Not taken in reset, the run completes after release
==============================  ============================================================

The heartbeat sequence (``tile_scan_heartbeat``) runs the cases below, each
with the monitor matching every heartbeat to its shift.

==============================  ============================================================
Case                            Checks
==============================  ============================================================
8,192 shifts at full rate       16 heartbeats, each within 16 cycles of its shift
1,101 and 1,202 shifts with     2 heartbeats each, so 1,700 captures add none
1,100 and 600 captures
Backpressure on the flits,      4 heartbeats in 2,100 shifts and 1 in 600, none early
chains and messages
Chains held not ready for       None during either stall, before and after the first
3,000 cycles, twice             heartbeat, 2 in the run of 1,400 shifts
No slice for 3,000 cycles       None while waiting for data, 1 in 1,000 shifts
Runs of 700 then 500 shifts     1 then none, so the count restarts at each run
Set-up after 700 shifts         1 in the first run, none in the 400 shifts of the second
Abort after 700 shifts          1 before the abort, none after it, none in the next run of
                                400 shifts
Idle for 2,000 cycles           No heartbeat outside a run
==============================  ============================================================

4.2 MBIST
---------

The cases of ``tb_mbist`` are listed below. Each checked run is compared
with ``hw_ref_march`` on the ``MBIST_FAIL`` reports, the ``COMPL``, every
failing word on the analyser port, the start and end pulses, the operation
count per SRAM, ``MBIST_STATUS``, ``MBIST_FAILS`` and the 8 log entries.

A monitor times every heartbeat from the edge at which its run's command is
taken, and the run ends when its ``COMPL`` is taken. Heartbeat ``k`` may not
be offered before ``512 * k - 1`` cycles and, while messages are taken at
once, must come by ``512 * k + 24``, which leaves room for the reports that
go ahead of it. Every heartbeat due more than 8 cycles before the ``COMPL``
is offered must have been sent, and none may be offered outside a run.
Heartbeats may fall between reports, and the reports and the ``COMPL`` keep
their order.

==============================  ============================================================
Case                            Checks
==============================  ============================================================
Stuck-at 0 and 1, no-rise,      Both built-in programs catch each defect
no-fall and three couplings
Read latency 1 to 4             Mixed random defects, messages ready 40 % of cycles
Programmed elements             All backgrounds, up to 4 operations, both orders,
                                program registers read back
Background mismatch             Every word fails, log and reports hold the first 8
Refused commands                Row bits above 10, one-word memory, algorithm 3,
                                empty program, wrong type, writes to read-only registers
Repair through the chain        Failing SRAM passes after a row and two column repairs,
                                repair registers of all SRAMs checked
Abort in mid-run                ``COMPL`` ABORTED, analyser result not usable, program
                                write refused while busy
Power drop in mid-run           ABORTED, not usable, a clean run after power returns
Power fall after the last read  ABORTED although the fall is seen after the compare
Command under abort             Taken while ``abort_i`` is high, ``COMPL`` ABORTED, result
                                not usable
Reset under traffic             ``MBIST_FAILS`` read and a command in the first cycle
==============================  ============================================================

The heartbeat sequence (``tile_mbist_heartbeat``) runs the cases below. Each
expected count is ``floor(cycles / 512)``, counting the cycles of a run from
its command to its ``COMPL``.

==============================  ============================================================
Case                            Checks
==============================  ============================================================
Idle for 3,000 cycles           No heartbeat
March C- over 8,192 words       160 heartbeats, 512 cycles apart, failing words reported
                                between them
61 operations a word over 256   30 heartbeats with messages taken 40 % of cycles
words
March C- over 128 words, then   2 heartbeats, then none, so the count restarts at each run
over 32 words
Refused command, checkerboard   No heartbeat
over 64 words
Abort after 1,300 cycles        2 heartbeats, none after the ``COMPL`` ABORTED
Power lost after 2,100 cycles   4 heartbeats, none after the ``COMPL`` ABORTED
==============================  ============================================================

The gate sequence (``tile_mbist_gate``) holds ``repair_ready_i`` low before
and after a run and checks that the run and its ``COMPL`` wait, that abort
ends either wait, and that a wait of 64 heartbeats ends BUSY without a run.
The boundary of that bound (``tile_mbist_wait_edge``) is placed from the
edge ``c`` that takes the command. The 64th heartbeat of the wait falls due
in the cycle that ends at ``c + 32,769``, and each case raises one signal
from the edge before it, as listed below.

===============================  ===========================================================
Case                             Checks
===============================  ===========================================================
``repair_ready_i`` in the cycle  63 heartbeats before it, the run of 640 operations and a
of the 64th heartbeat            ``COMPL`` OK, ``MBIST_STATUS`` OK, no BUSY end
``abort_i`` for that cycle only  The run starts without operations and ends ABORTED, result
                                 not usable
``repair_ready_i`` one cycle     ``COMPL`` BUSY after 64 heartbeats, no analyser pulse and no
later                            operation
``abort_i`` one cycle later      As above
===============================  ===========================================================

4.3 Network interface
---------------------

``tb_ni`` acts as the router and as the controller. It spends the NI's
buffer credits, returns the NI's link credits after random delays, keeps to
the end-to-end credits and checks framing, VC use and credits on the link.
It checks on every cycle that ``abort_o`` is high while ``fence_i`` is high
or ``pwr_ok_i`` is low, allowing one cycle for a change, and low otherwise.
Its cases are listed below. The same testbench with ``HubMode = 1`` runs as
``tb_ni_hub``.

==============================  ============================================================
Case                            Checks
==============================  ============================================================
Register round trips            Accesses on ``reg_req_o``, answers from the addressed unit,
                                NI registers, unmapped and refused addresses
Mixed traffic                   Unit commands, SCAN and RSP packets whole and in order,
                                unit messages packetized unchanged, REQ packets
Backpressure                    Every stream and the link at 45 %
Unknown and malformed types     ``COMPL`` ERROR unit REGS, ``NI_UNKNOWN`` counts
Credit on command taken         No CTRL credit while the unit holds ready low
Credit order                    No ``CREDIT`` overtakes a unit message handed over before
                                its credits became due
Two VCs of one VNET             Flits interleaved on the link, packets delivered in head
                                order
Fence                           Commands answered FENCED, SCAN packets sunk, credits
                                returned, RSP delivered, ``abort_o``
Power low alone                 Commands answered ABORTED
Fence during delivery           A packet already offered is delivered whole
Reset under traffic             Outputs idle in reset, ready low in the first cycle, a
                                flit taken in the first cycle after reset
Hub mode                        Packets of every VNET pass unchanged both ways, no credits
==============================  ============================================================

The fence sequences are listed below. A SCAN packet whose head has not been
offered on ``rx[SCAN]`` when the fence is first seen must be sunk, and one
whose head was offered must be delivered whole. A command already queued in
the NI when the fence starts may reach its unit or be answered FENCED (or
ABORTED), exactly once. Every credit must come home, and the count of each
kind must equal the packets sent. A malformed packet under the fence is
counted in ``NI_UNKNOWN`` as it is outside one.

=============================  ===========================================================
Case                           Checks
=============================  ===========================================================
``tile_ni_fence``: fence,      Every command of every type answered FENCED, ABORTED, or
power low alone, and both,     FENCED again, naming its unit. No register access or unit
each under random traffic      command. Every SCAN packet sunk and credited, RSP
                               delivered, REQ and unit messages sent, ``abort_o`` held
``tile_ni_fence``: release     ``NI_SCRATCH`` unchanged by fenced writes, ``NI_STATUS``
                               and ``NI_UNKNOWN`` read, traffic as usual
``tile_ni_fence``: queued at   Three unit commands held back by ``cmd_ready_i`` and three
the fence and at a power loss  SCAN packets by ``rx_ready_i``. One packet delivered, two
                               sunk, every credit returned
``tile_ni_fence_midpacket``:   A SCAN packet offered and not taken, one queued whole and
body flits after a fence or a  one whose body arrives after the fence, on the same VC as
power loss                     the first. One delivered and two sunk. A ``REG_WR`` whose
                               tail arrives after the fence is answered FENCED (ABORTED)
                               and not written. The held packets' VCs take the next
                               packets, under the fence and after it
``tile_ni_fence_midpacket``:   A fence raised as a head arrives and lowered before its
fence at the head              body. The packet and a ``REG_WR`` whose head came before
                               the fence are sunk to their tails, and the next packet on
                               the VC is delivered
=============================  ===========================================================

4.4 Chain hold and report credit of the LRC
-------------------------------------------

``tb_lrc`` is described with the repair unit testbenches. Four of its tests
check the hold of chain loads under an MBIST run and the report credit. The
testbench drives ``mbist_run_i`` in place of the MBIST, fails any shift or
``update`` while it is high, and plays the controller, which returns the
report credit some cycles after each report unless a test holds it back.
The expiry at the retry limit is expected only with room for its report, so
with at most one report in the queue beside the request's claim. A run's
``COMPL`` is modelled from the MBIST document as offered one edge after the
first cycle with ``repair_ready_o`` high from the cycle that ends at
``m + 8``. The tests are listed below.

======================  ===================================================================
Test                    Checks
======================  ===================================================================
``lrc_run_hold``        A ``RELOAD``, a grant after a RESTART of a request at its retry
                        limit, a rise of power and soft entries, each during a run. No
                        load under the run, ``LRC_STATUS`` shows the load held, and the load
                        starts within its fill time after the run
``lrc_report_credit``   Reports held behind the credit, later results held while the
                        queue lacks room for two, a ``COMPL`` passing a waiting report,
                        and credits returned after delays of up to 300 cycles
``lrc_run_edge``        A ``RELOAD`` taken at each edge from ``m + 6`` to ``m + 9`` of a run
                        without fail. The ``update`` edge, the run's ``COMPL`` and the
                        ``RELOAD``'s ``COMPL`` are checked against the outcome table of
                        the LRC document
``lrc_report_limit``    Two reports held behind the credit, a third request sent and
                        expired at its retry limit (timeout 60, limit 1). No report and no
                        further resend, ``repair_ready_o`` low until a pop in one case and
                        until the answer's chain load has completed in the other
======================  ===================================================================

5. Running
==========

``HW_ROOT`` must point at the repository. The Verilator builds are given
below. The same file lists run in the team simulator, whose commands are
kept with the other tool settings in ``tools/``.

.. code-block:: sh

   V="verilator --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique"
   $V -f rtl/common.f -f rtl/tile/scanhost.f -f dv/ref/ref.f -f dv/models/models.f \
      -f dv/tile/tb_scanhost.f --top-module tb_scanhost -Mdir build/tiletb/scanhost
   $V -f rtl/common.f -f rtl/tile/mbist.f -f dv/ref/ref.f -f dv/models/models.f \
      -f dv/tile/tb_mbist.f --top-module tb_mbist -Mdir build/tiletb/mbist
   $V -f rtl/common.f -f rtl/ni/ni.f -f dv/tile/tb_ni.f --top-module tb_ni \
      -Mdir build/tiletb/ni
   $V -f rtl/common.f -f rtl/ni/ni.f -f dv/tile/tb_ni.f --top-module tb_ni -GHubMode=1 \
      -Mdir build/tiletb/ni_hub
   build/tiletb/mbist/Vtb_mbist +seed=1 +verilator+seed+1 +verilator+rand+reset+2
   build/tiletb/mbist/Vtb_mbist +seed=3 +TEST=heartbeat

6. Results
==========

Every row of the test list for these testbenches was run in both
simulators, with the results below. The run times are those of the
simulation alone. The heartbeat and fence tests were also run on seeds 11
to 16, and the default sequences on seeds 11 to 14 from a random state, all
passing in both simulators.

===========================  =====  ======  ==============  =========
Test                         Seed   Result  Team simulator  Verilator
===========================  =====  ======  ==============  =========
``tile_scanhost``            1      PASS    0.7 s           0.1 s
``tile_scanhost_init``       2      PASS    0.7 s           0.2 s
``tile_scan_heartbeat``      3      PASS    1.2 s           0.7 s
``tile_mbist``               1      PASS    1.7 s           0.5 s
``tile_mbist_init``          2      PASS    1.8 s           0.6 s
``tile_mbist_heartbeat``     3      PASS    2.9 s           1.8 s
``tile_mbist_gate``          6      PASS    1.5 s           0.7 s
``tile_mbist_wait_edge``     7      PASS    2.2 s           2.0 s
``tile_ni``                  1      PASS    0.7 s           0.1 s
``tile_ni_init``             2      PASS    0.7 s           0.1 s
``tile_ni_hub``              3      PASS    0.3 s           0.1 s
``tile_ni_fence``            4      PASS    0.7 s           0.1 s
``tile_ni_fence_midpacket``  5      PASS    0.4 s           0.1 s
===========================  =====  ======  ==============  =========

The tests of section 4.4 were run with every other ``lrc_`` test in both
simulators (``make test-team`` and ``make test-verilator``), and all passed.
The four took at most 1.9 s in the team simulator and 0.3 s in Verilator.

In ``tile_scan_heartbeat`` every heartbeat was offered 2 cycles after its
512th shift. In ``tile_mbist_heartbeat`` heartbeats came 512 cycles apart,
at most 3 cycles after the 512th cycle counted from the command. In the
queued cases of ``tile_ni_fence`` the command held in the NI's output
register reached its unit and the two behind it were answered by the NI.
