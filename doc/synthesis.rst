=====================================
Haworth-PSN Synthesis and Timing
=====================================

1. Method
=========

The large build of hw_top (``MeshX`` = ``MeshY`` = 4, ``Srams`` = 64,
``FuseRecords`` = 128) is synthesized for the ASAP7 RVT cells and timed at the
slow corner (SS) with the constraints of ``syn/hw_top.sdc``. The fabric clock
``clk_i`` is timed at 360 MHz (2,780 ps) and ``tck_i`` at 50 MHz (20,000 ps).
``make synth`` runs the step outside the per-landing CI and writes the log,
the netlist and the unit table (``units.txt``) to ``build/synth``. It fails
on negative setup slack.

The whole design is synthesized in one run of about two minutes, so it is not
split into units. Each unit is kept as a module of its own, so that its cells
and slack can be read apart. The hub and tile wrappers then hold only their
glue logic, and the cells and registers of hw_top itself (reset and power
synchronizers) form a row of their own. The run takes the sources that
``rtl/hw_top.f`` lists, and a unit that is not yet instantiated is reported
as absent. RAM macros are read whenever the sources name them. No
instantiated unit has an array over 4,096 bits yet, so the netlist holds no
macro.

Slack is taken at each register data pin and output port, with ideal clocks
and wire loads estimated from fan-out, before any repair. Nets of high fan-out
are left to layout for buffering, which makes paths from them look slower
than they will be. Hold is not timed before clock tree synthesis.

2. Clocks and port delays
=========================

The two clocks are asynchronous. The TAP's fabric-access request is the only
designed path between them (Interface Specification, sections 4 and 9.3).
Every port but the two clocks has a maximum and a minimum delay, as listed
below. Times are in picoseconds.

.. list-table::
   :header-rows: 1
   :widths: 50 16 12 12

   * - Ports
     - Clock edge
     - Maximum
     - Minimum
   * - APB inputs, ``axi_rsp_i``, ``fuse_rsp_i``, ``scan_rsp_i``,
       ``sram_rdata_i``, ``repair_data_i``
     - ``clk_i`` rising
     - 700
     - 50
   * - APB outputs, ``irq_o``, ``axi_req_o``, ``fuse_req_o``,
       ``scan_req_o``, ``sram_req_o``, ``repair_req_o``
     - ``clk_i`` rising
     - 700
     - 50
   * - ``tms_i``, ``tdi_i``
     - ``tck_i`` falling
     - 2,000
     - 200
   * - ``tdo_o``, ``tdo_oe_o``
     - ``tck_i`` rising
     - 2,000
     - 200
   * - ``rst_ni``, ``test_mode_i``, ``pwr_ok_i``
     - ``clk_i`` rising
     - 700
     - 50
   * - ``trst_ni``
     - ``tck_i`` rising
     - 700
     - 50

The JTAG probe drives TMS and TDI on the falling edge of TCK and samples TDO,
which the TAP drives on the falling edge, at the next rising edge.

3. Timing exceptions
====================

The exceptions of the constraints are listed below with their reasons. Each
carries a one-line comment in ``syn/hw_top.sdc``.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Exception
     - Paths
     - Reason
   * - False path
     - From ``rst_ni`` and ``trst_ni``
     - Asynchronous resets, each released through a reset synchronizer.
   * - False path
     - From ``pwr_ok_i``
     - Asynchronous cluster power status, taken through a two-flop
       synchronizer in hw_top.
   * - False path
     - From ``test_mode_i``
     - Static in operation. It only selects the bypass of the reset
       synchronizers.
   * - Maximum delay 2,780 ps, no hold check
     - TAP request fields (``req_data_q`` of hw_access_cdc_tck) to
       ``clk_i``
     - The four-phase handshake holds the fields stable while the request
       level crosses two synchronizer stages, so they only need to settle
       within one fabric clock, and they never change near the sampling
       edge.
   * - Maximum delay 2,780 ps, no hold check
     - Answer data (``ack_data_q`` of hw_access_cdc_clk) to ``tck_i``
     - The same holds for the answer data while the answer level crosses.
   * - False path
     - ``tck_i`` to the first stage of the request synchronizer
     - Level into a two-flop synchronizer.
   * - False path
     - ``clk_i`` to the first stage of the answer synchronizer
     - Level into a two-flop synchronizer.
   * - False path
     - ``clk_i`` to the set and reset pins of ``tck_i`` registers
     - The fabric reset asserts the TAP-side registers asynchronously and
       is released by a reset synchronizer in the TCK domain.
   * - False path, before placement only
     - To every set and reset pin of a register
     - The reset nets are not buffered before placement, so only data pins
       are timed. The layout flow times recovery.

The maximum delays bound the skew between the fields and their level to less
than the two cycles of the synchronizer, so the fields have settled when the
level is seen. Every other path between the clocks is cut. The constraints
were also read by the OpenROAD timer on the synthesized netlist, where every
path between the clocks falls under one of these exceptions.

4. Results
==========

``make synth`` gave the following figures for the whole design, on the RTL
with the registered host offer and the held turns of the scheduler
(hw_sched test scheduler, sections 4.4 and 6.2), on the shared machine
beside other work.

==================================  ==============================================================
Figure                              Value
==================================  ==============================================================
Cells                               1,597,495
Registers                           382,610
Cell area                           237,562 um2
Worst setup slack, ``clk_i``        35.2 ps, hw_sched, a cluster's window of uncredited SCAN
                                    packets (``u_cluster.scan_head_q``) through the answer charge
                                    into an entry of the job event queue (``u_jq.mem_q``)
Worst setup slack, ``tck_i``        2,572 ps, answer data into the TAP's status (maximum delay)
Slack, layout estimate              356 ps (wires, clock tree and port buffers estimated)
Run time                            116 s of wall time, 1.5 GB of memory at the peak
==================================  ==============================================================

The cells and worst setup slack of each unit are listed below. Cells are
summed over the instances of a unit, and its slack is the worst of them. A
dash marks a unit without endpoints in that clock.

==============  =========  =========  ===========  ===========
Unit            Instances  Cells      Slack clk    Slack tck
                                      (ps)         (ps)
==============  =========  =========  ===========  ===========
hw_access       1          1,636      1,357        2,572
hw_sched        1          57,256     35           \-
hw_pdma         1          46,073     297          \-
hw_alloc        1          36,265     212          \-
hw_ni           18         273,836    995          \-
hw_rtr          16         772,736    67           \-
hw_scanhost     16         73,872     894          \-
hw_mbist        16         81,984     920          \-
hw_bira         16         117,344    450          \-
hw_lrc          16         124,672    814          \-
hw_hub          1          3          \-           \-
hw_tile         16         11,680     \-           \-
hw_top          1          138        1,172        7,900
Total                      1,597,495
==============  =========  =========  ===========  ===========

The rows of hw_hub and hw_tile count the wrappers' own glue only. The endpoint
of hw_top in ``clk_i`` is a cluster output (``scan_req_o``), and in ``tck_i``
it is ``tdo_o``.

The slack of a unit moves between runs whose sources differ only in another
unit, because a change anywhere in the sources reorders the synthesis of the
whole design. The run before this release's allocator error flag and the
SCAN packet buffer's read bound gave hw_sched 58 ps, hw_pdma 114 ps and
hw_alloc 180 ps, against 80 ps, 385 ps and 584 ps above. That run and a run
with a variant of hw_pdma that also
chose its list counts by the take at the end differed only in hw_pdma.
hw_sched gave 58 and -6 ps in them, and hw_alloc 180 and 495 ps. The
variant was not kept, since its run failed. The run before the staging
slots' join, whose sources differed further only in three assertion lines
of hw_sched_cq, gave hw_sched 166 ps and hw_alloc 623 ps. The earlier
difference of hw_pdma, 219 ps and then 69 ps on unchanged RTL, is most
likely of the same kind. A margin before placement therefore holds only
where it exceeds this spread, which reached 443 ps. The release RTL gave
hw_sched 80 ps, hw_pdma 385 ps, hw_alloc 584 ps and hw_rtr 115 ps, and the
run above, whose sources differ only in hw_sched, gave hw_alloc 212 ps and
hw_rtr 67 ps.

5. Paths
========

One path missed the clock after the allocator was wired in: the record state
of the fuse store through the find-first of the grant stage to the write
enables of the 4,096-bit fuse shadow, 74 ps short. A relocated record now
has its data written in the cycle after its take, and the shadow's write
enables no longer wait for the take (allocator document, section 4). The
clock was not relaxed.

In the run before this one, hw_pdma had 69 ps from a ring's state through
the read choice and the tail pointer of the chosen cluster to the links of
the staging slots' lists (``u_slots.next_q``). A slot now joins its list in
the cycle after its allocation, from registers, and the descriptor check's
multiply is split over its two stages (Pattern DMA document, sections 4.2
and 5.3). The links now have 1,794 ps, and the unit's worst paths start in
hw_sched and enter through the take. Within hw_pdma, the longest path from
a ring to the AR register has 286 ps. The tightest paths of that run, before
this release's allocator error flag and SCAN packet buffer read bound, are
listed below. In the run on the release RTL the worst path of hw_sched was
the same one, at 79.7 ps.

==============  ====================================================================
Unit            Path
==============  ====================================================================
hw_sched        A host's pending descriptor to the deficit counters of the weighted
                round robin (``u_drr.deficit_q``), slack 58 ps.
hw_pdma         A host's pending descriptor in hw_sched through the scheduler's take
                to a ring's count of packets left (``u_ring.takes_left_q``), slack
                114 ps. The take reaches the DMA 1,737 ps into the cycle.
hw_rtr          An input's lookahead register through the lookahead's switch
                allocation to the lookahead register of an output
                (``u_output.out_la_q``), slack 115 ps.
hw_alloc        The fuse store's record state to the one-hot relocation register
                (``u_store.reloc_onehot_q``), slack 180 ps.
hw_bira         The fail list's column match to its entries (``u_list.entry_q``),
                slack 589 ps.
==============  ====================================================================

The path from a host's pending descriptor to the deficit counters was cut
by registering the host class's offer (hw_sched test scheduler, section
4.4). In the run of section 4 the paths from the pending descriptors end at
the offer registers, with 1,420 ps or more, and a timing query on its
netlist from ``u_host.pending_desc_q`` to ``u_drr.deficit_q`` found no path.
The worst paths of hw_sched in that run are listed below.

==========================================================  =========  =========
Path                                                        Endpoints  Slack
                                                            under      (ps)
                                                            300 ps
==========================================================  =========  =========
A cluster's window of uncredited SCAN packets               45         35.2
(``u_cluster.scan_head_q``) through the answer charge into
an entry of the job event queue (``u_jq.mem_q``)
A DMA ring's count of packets left in hw_pdma               19         198.6
(``u_ring.takes_left_q``) through ``pkt_valid`` and a
cluster's eligible and held flags into the deficit
counters (``u_drr.deficit_q``)
==========================================================  =========  =========

Neither has a margin that the spread between runs keeps. The first did not
appear among the worst paths of earlier runs, and its sources did not
change. The second starts in hw_pdma and reaches the round robin through
the DMA's offer (``pkt_valid`` and ``pkt_info``).

The path into hw_pdma crosses two units. The layout constraints of a unit
give each port 700 ps (section 6), and the take arrives about 1,040 ps
later than that, so hw_pdma synthesized alone has 427 ps (Pattern DMA
document, section 12) where the whole design gives it 114 ps.

6. Layout
=========

``make pnr`` lays out every unit of both builds alone, from one
configuration (``syn/layout/config.mk``) and one set of constraints
(``syn/layout/hw_unit.sdc``). Units without build parameters (hw_ni, hw_rtr,
hw_scanhost, hw_mbist, hw_bira) give the same netlist in both builds and are
laid out once. The NI is laid out twice, as the tiles instantiate it (hw_ni)
and as the hub's controller port does (hw_ni (hub)), because only the hub's
NI holds the SCAN packet buffer. hw_tile, one cluster's router, NI, scan host,
MBIST, BIRA and LRC with the tile's glue between them, is laid out whole in
each build. Each unit is synthesized at the slow corner, placed and routed
by the stock ASAP7 flow of OpenROAD-flow-scripts, and timed at the WC and BC
corners with the parasitics extracted after routing. The DMA's staging buffer
is the kit's 64x256 macro, with a halo of 2 um. Each unit's ports get a
maximum delay of 700 ps and a minimum of 50 ps on ``clk_i``, a quarter of the
period at either end, and hw_access keeps the TAP's delays and the crossing's
exceptions of section 3. The routed netlist of each unit is then proved equal
to its RTL, and the inner stages of the unit's synthesis guide that search.
``scripts/check_layout.py`` reads the reports of every unit and fails a unit
on a missing report or field, a line it cannot parse, an unrouted net, a DRC
violation of the router, negative setup or hold slack at either corner, or a
netlist not proved equal.

The small build synthesizes to 358,446 cells whole (section 7), past the
requirements' limit of 40,000 cells for a whole layout, so both builds are
laid out unit by unit. The results below are those of one run of ``make pnr
PNR_JOBS=3 NUM_CORES=2`` on the RTL of this release, from an empty build
folder, which laid out the 18 units in 35 minutes of wall time on 6 cores of
the shared machine. ``scripts/check_layout.py`` passed every unit, and its
figures are listed below. An earlier run of the same RTL, before the
equivalence result was written as a report of its own, gave the same
figures for every unit. Cells count the standard cells of the logic (fill,
tap and tie cells excluded). Slack is in picoseconds.

==================  ========  =========  ===  =======  =======  =======  =======  ========
Unit (build)        Cells     Area um2   DRC  WC       WC       BC       BC       Equal to
                                              setup    hold     setup    hold     RTL
==================  ========  =========  ===  =======  =======  =======  =======  ========
hw_access (small)      2,121      318.3  0    1,693.4  36.3     1,891.3  31.0     proved
hw_access (large)      2,127      318.2  0    1,691.8  36.6     1,889.1  31.0     proved
hw_sched (small)      37,822    5,430.0  0    720.3    74.3     1,063.3  33.7     proved
hw_sched (large)      67,474    9,362.8  0    446.9    74.4     954.5    33.7     proved
hw_pdma (small)       26,253    5,423.1  0    930.3    66.0     1,580.9  21.4     proved
hw_pdma (large)       52,870    9,292.8  0    863.1    74.6     1,510.7  18.6     proved
hw_alloc (small)      11,586    1,732.2  0    1,165.1  71.8     1,625.3  36.4     proved
hw_alloc (large)      38,348    5,682.1  0    1,068.3  73.7     1,590.3  33.7     proved
hw_lrc (small)         8,276    1,237.9  0    931.1    55.9     1,158.7  31.0     proved
hw_lrc (large)         8,169    1,229.9  0    884.4    46.6     1,140.9  31.0     proved
hw_ni                 23,553    3,404.6  0    1,041.5  74.3     1,221.0  33.7     proved
hw_ni (hub)           20,390    2,926.0  0    1,118.3  67.0     1,631.7  33.9     proved
hw_rtr                61,349    8,630.7  0    901.7    73.8     1,535.8  33.6     proved
hw_scanhost            5,005      756.2  0    1,250.5  35.8     1,313.1  30.1     proved
hw_mbist               5,281      795.8  0    1,446.1  32.3     1,779.4  27.5     proved
hw_bira                7,361    1,025.2  0    1,154.7  43.2     1,271.4  33.3     proved
hw_tile (small)       97,331   14,107.5  0    660.9    60.6     1,114.6  23.5     proved
hw_tile (large)       97,663   14,154.7  0    473.7    65.2     1,039.7  24.4     proved
==================  ========  =========  ===  =======  =======  =======  =======  ========

Every net of every unit was routed, with no DRC violation of the router, and
every slack is positive at both corners. Every routed netlist was proved
equal to its RTL. The least setup slack is that of the large build's
scheduler at WC (446.9 ps), and the least hold slack that of the large
build's DMA at BC (18.6 ps).

An earlier run, on the RTL before the allocator error flag, the DMA's slot
join and the SCAN packet buffer's read bound, gave the same figures for
every unit whose RTL those changes left alone. In that run the equivalence
check of the large build's scheduler first ended undecided when its budget
of 1,200 s ran out, on the register of the admitted job cost
(``u_job.sum_q``), which adds the costs of 16 clusters in one cycle, so the
inner stages of synthesis are now given to the check as guidance. The check
of the hub's NI ended there without an answer, because its reference held
an unknown value at a read of the SCAN packet buffer past its last entry.
With the read index bounded, it is proved.

The glue of hw_hub outside its units, and that of hw_top (reset and power
synchronizers), are not laid out alone. The tile's glue is laid out in
hw_tile.

7. Gate-level test
==================

``make gate`` synthesizes the small build whole and simulates the netlist in
the team's simulator with the PDK's functional cell models, four-state and
without timing, so every register starts unknown. The testbench
(``dv/gate/tb_gate.sv``) runs the boot, test, repair and reboot flow through
the pins alone. It holds the JTAG and APB hosts, the AXI memory, the fuse
macro model, and on every cluster a power switch and a cluster model with
the SRAM cell models and the wrappers' repair registers. Every expected value
comes from the reference model: the March engine gives the failing words,
the analyser rules give the analysis, which the exhaustive solver must judge
valid, the cache model gives the requests and the cache registers, the
allocator model gives the answers, the registers and the fuse programming,
and the path model gives every completion-queue entry. The same testbench
runs on the RTL as the test ``top_gate_flow`` in both simulators.

The control outputs are sampled at every falling edge of the fabric clock
from the fourth edge inside the first reset to the end of the test, through
the fabric reset of the reboot. They are ``tdo_oe_o``, ``pready_o``,
``pslverr_o``, ``irq_o``, the valid and ready bits of ``axi_req_o``, the
strobe and write bits of ``fuse_req_o``, and of every cluster the shift and
capture of ``scan_req_o``, the test enable, request and write of
``sram_req_o``, and the shift and update of ``repair_req_o``. A failed step
ends the test. The steps are listed below.

==================  ===========================================  =============================================
Step                Stimulus                                     Checks
==================  ===========================================  =============================================
Reset               ``rst_ni`` and ``trst_ni`` low for 16        Control outputs known from the fourth edge
                    cycles from unknown state
IDCODE              JTAG IDCODE scan                             0x14850001
Boot                Blank fuse macro                             One read of every record in order,
                                                                 ``ALLOC_STATUS``, ``ALLOC_COUNTS``,
                                                                 ``ALLOC_FUSE``, ``ALLOC_ACTIVE[c]`` and
                                                                 ``ALLOC_STATE[k]`` equal to the model,
                                                                 ``CL_STATUS[12]`` of every cluster
Test                Over APB: the lock, program on grant at      Two ``MBIST_FAIL`` and ``COMPL`` FAIL as the
                    the macro's minimum times, quota 1 and cap   March engine predicts, one request granted
                    0 for every cluster. One stuck-at-0 cell     by the model
                    in SRAM 1 of cluster 1 (row 5, column 1,
                    bit 9) and a March C- ``MBIST_RUN`` over
                    16 rows of 2 words
Repair              None                                         Fuse operations and contents equal to the
                                                                 model's programming, ``IRQ_STATUS`` bit 7
                                                                 raised and cleared, the allocator registers
                                                                 and ``ALLOC_SHADOW[0]``, and through
                                                                 ``REG_RD`` ``LRC_STATUS``, ``LRC_LAST``,
                                                                 ``LRC_UNREPAIRED0``, ``LRC_ENTRY[0]``
                                                                 (granted) and ``LRC_CHAIN`` against the
                                                                 loads seen at the pins. Every wrapper
                                                                 register of the cluster equal to the
                                                                 cache model
Rerun               Over APB: the same ``MBIST_RUN``             ``COMPL`` OK, no request and no report, the
                                                                 same cache checks, completion queue empty,
                                                                 ``SCHED_STATUS`` zero
Reboot              ``rst_ni`` low for 16 cycles, fuses and      Boot read, record 0 owned by cluster 1,
                    SRAMs kept                                   allocator registers, and the cache registers
                                                                 and wrappers of every cluster, with the
                                                                 record as a fuse-loaded entry of cluster 1
Last rerun          Over JTAG: the lock and the same             ``COMPL`` OK, no request, allocator and cache
                    ``MBIST_RUN``, settings back at zero         of cluster 1 as before, queue empty
End                 None                                         No bus, chain, fuse or JTAG protocol error in
                                                                 the models
==================  ===========================================  =============================================

The runs of ``make gate`` gave the figures below. The first ran on the RTL
before the allocator error flag, the DMA's slot join and the SCAN packet
buffer's read bound, on the shared machine at a load average of 30 to 45 on
8 cores. The second ran on the RTL of this release, on 6 of the 8 cores
beside other work. Every figure of the simulation was the same in both
runs, and those that differ are given for each.

==================================  ===============================================================
Figure                              Value
==================================  ===============================================================
Cells of the netlist                358,395 (88,142 registers) in the first run, 358,446 (88,180
                                    flip-flops in the cell report) on this RTL
Worst setup slack, ``clk_i``        74.7 ps in the first run, 384.7 ps on this RTL, before placement
Wall time of ``make gate``          First run 313 s (216 s of processor time): synthesis 262 s,
                                    simulation 51 s with its compile, on two threads. On this RTL
                                    the synthesis step reported 158 s
Simulated cycles                    23,065, about 450 a second of wall time with the compile
Result                              PASS, 860 checks, every control output known in all 23,062
                                    sampled cycles
Boot                                Done 2,192 cycles after reset, every chain loaded 2,888
                                    cycles after reset, and the same within 2 cycles at the reboot
Test                                ``COMPL`` FAIL 1,101 cycles after the ``MBIST_RUN`` was
                                    staged, with the grant and the chain load before it. Fuse
                                    programming of 10 operations done by cycle 4,182
Reruns                              ``COMPL`` OK 418 cycles after staging over APB, 9,518 over
                                    JTAG
==================================  ===============================================================

Three other runs of the simulation alone on the same netlist took 33 s,
63 s and 77 s of wall time. The whole flow runs on the netlist in about a
minute, so nothing was cut. Every cycle count that the test prints was the
same in the RTL runs of ``top_gate_flow`` in both simulators, which passed
as listed below. They ran through the test runner with two jobs, without
coverage, at the same load.

=================  ======  =============================================================
Simulator          Result  Time
=================  ======  =============================================================
Team's simulator   PASS    36 s of wall time with the compile (30 s of processor time)
Verilator          PASS    9.5 s run, after a build of 35 s verilation and 195 s compile
                           on one core
=================  ======  =============================================================

Three copies of the netlist, each with one planted fault, were run with the
same command. Each failed the test, as listed below.

=============================================  ==========================================================
Fault in the copy                              First failure
=============================================  ==========================================================
Update pin of cluster 1's repair chain         Step repair: ``LRC_CHAIN`` counts 3 loads where the
(``repair_req_o[3]``) held low                 wrappers saw none, and SRAM 1's wrapper register reads
                                               zero instead of the row repair
Fuse strobe (``fuse_req_o[13]``) driven from   A control output unknown at the fourth edge inside reset,
an undriven net                                then no fuse operation in the boot read and every record
                                               read as lost
Fuse write select (``fuse_req_o[12]``) held    Step repair: 192 fuse operations where the model expects
low at the pin                                 10, record 0 blank, and the allocator relocates the record
                                               until every record is lost
=============================================  ==========================================================

The top-level repair testbench (Test, Repair and Reboot Test Plan) is not
run on the netlist, because it binds its monitors to the routers' and tiles'
ports, which the flat netlist does not keep. The gate-level test covers less
than it does: one cluster, one defect, one record, the settings written over
APB alone, and no scan, DMA or power switching. The netlist is simulated
without timing, so the test checks function and reset, not timing.

8. Timing budgets between units
===============================

Every unit is laid out alone with 700 ps of input delay and 700 ps of output
delay on each fabric port (section 6). Together these cover only half the
cycle, so a path that leaves one unit late and enters another is timed in
neither layout, and the glue of hw_hub and hw_top is timed only before
placement. The budgets below divide the cycle between the two ends of every
signal that crosses a unit boundary. The layouts still use the 700 ps
constraints, and these budgets are the basis for the next constraints of the
units. Signals between the units of one tile are timed in the layout of
hw_tile and are not listed.

8.1 Budget rule
---------------

At each boundary the source's budget, from the clock edge to its output port,
and the sink's budget, from its input port to the setup of the capturing
flop, add up to the cycle of 2,780 ps less the wire allowance of the
boundary. The output delay of the source is then the cycle less the source's
budget, and the input delay of the sink is the cycle less the sink's budget.
A registered output needs only clock-to-q, taken as 150 ps, and a registered
input needs only setup, taken as 50 ps. The ASAP7 RVT flop (DFFHQNx1) gives
110 ps to 130 ps of clock-to-q and 20 ps to 35 ps of setup at the slow corner
for the slews and loads of a port, and the rounding up covers the skew
between the clock trees of two units. An end marked gated has at most about
four levels of gates between its flop and the port (a count compare, an
enable or a four-entry read mux), and it is given 300 ps. The other end of a
signal then takes the rest of the cycle. Where both ends are registered or
gated, the source keeps its own figure and the sink takes the rest. Where
neither end is, the source keeps the delay that synthesis or a reading of its
logic gives it.

The wire allowances are listed below. They assume that every unit is placed
at the 50% utilization of its layout, so that a tile (14,155 um2 of cells in
the large build) is a square of about 168 um and the hub (30,508 um2 in its
units) one of about 250 um. A long wire on M6 or M7, repeated with BUFx12f
cells, is taken to cost 0.5 ps per um at the slow corner. This rate is
estimated from the PDK's extraction values for those layers (about 12 ohm and
0.15 fF to 0.18 fF per um) and the buffer's delay table, and it was not
measured on a layout.

================  ====================================================  =========
Boundary          Length                                                Wire (ps)
================  ====================================================  =========
Hub               Between two units of the hub, up to the width and     250
                  height of the hub (about 500 um)
Mesh link         Router to router, and hub endpoint to router (0,0),   100
                  one tile pitch (about 170 um)
Far tile, large   Hub to the centre of tile (3,3), about 1,300 um       700
Far tile, small   Hub to the centre of tile (1,1), about 600 um         350
Hub pin           A pin of hw_top to a unit of the hub                  250
Tile pin          A pin of hw_top to its tile                           100
================  ====================================================  =========

The outside of a pin keeps the 700 ps of section 2, so a unit at a pin takes
the cycle less 700 ps and the wire. The gates of the hub's glue (the OR of
the interrupt events) fall within the hub's allowance.

A budget at an end with logic is met where it is at least the bound of that
unit, which is 2,080 ps less the unit's least setup slack at WC in section 6.
The layout timed every port path of the unit against 2,080 ps and left at
least that slack, so no port path of the unit needs more than its bound. For
a path from an input of a unit to one of its outputs the layout allowed
1,380 ps, and the bound is 1,380 ps less the slack. The bounds are listed
below.

==============  ===========  ===========
Unit            Bound small  Bound large
                (ps)         (ps)
==============  ===========  ===========
hw_access       387          388
hw_sched        1,360        1,633
hw_pdma         1,150        1,217
hw_alloc        915          1,012
hw_ni (hub)     962          962
hw_tile         1,419        1,606
==============  ===========  ===========

8.2 Budgets
-----------

The budgets of every boundary signal of the large build are listed below in
picoseconds. Out and In tell whether the signal leaves a flop at the source
and enters a flop at the sink, as read from the RTL of the driving and
receiving units. A multi-bit signal is marked by its worst bits, so the
flits into a router are marked no because the head's destination feeds the
route of the bypass. Units are named without their prefix, R(0,0) is the
router of tile (0,0), and the hub's two NIs are named by their endpoints.
The hub units that read ``lock_owner`` are hw_sched, hw_pdma and hw_alloc.
Met is yes where every end with logic is within its bound, yes (R) where the
source rests on a reading of its logic instead, and untimed where no
constraint times the signal today.

============================  ==========  ============  =======  =====  ======  ====  ======  =====  =======
Signal                        From        To            Bits     Out    In      Wire  Source  Sink   Met
============================  ==========  ============  =======  =====  ======  ====  ======  =====  =======
``unit_req[HUB_UNIT_SCHED]``  access      sched         48       gated  no      250   300     2,230  yes
``unit_req[HUB_UNIT_PDMA]``   access      pdma          48       gated  no      250   300     2,230  yes
``unit_req[HUB_UNIT_ALLOC]``  access      alloc         48       gated  no      250   300     2,230  yes
``unit_rsp[HUB_UNIT_SCHED]``  sched       access        33       yes    no      250   150     2,380  yes
``unit_rsp[HUB_UNIT_PDMA]``   pdma        access        33       yes    no      250   150     2,380  yes
``unit_rsp[HUB_UNIT_ALLOC]``  alloc       access        33       yes    no      250   150     2,380  yes
``lock_owner``                access      hub units     2        yes    no      250   150     2,380  yes
``sched_irq_event``           sched       access        8        gated  no      250   300     2,230  yes
``pdma_irq_event``            pdma        access        8        yes    no      250   150     2,380  yes
``alloc_irq_event``           alloc       access        8        yes    no      250   150     2,380  yes
``ctrl_tx_valid``             sched       ctrl NI       4        gated  gated   250   300     2,230  yes
``ctrl_tx_flit``              sched       ctrl NI       4 x 66   yes    gated   250   150     2,380  yes
``ctrl_tx_ready``             ctrl NI     sched         4        gated  no      250   300     2,230  yes
``ctrl_rx_valid``             ctrl NI     sched         4        gated  no      250   300     2,230  yes
``ctrl_rx_flit``              ctrl NI     sched         4 x 66   gated  no      250   300     2,230  yes
``ctrl_rx_ready``             sched       ctrl NI       4        yes    gated   250   150     2,380  yes
``alloc_rx_valid[VNET_REQ]``  alloc NI    alloc         1        gated  gated   250   300     2,230  yes
``alloc_rx_flit[VNET_REQ]``   alloc NI    alloc         66       gated  yes     250   300     2,230  yes
``alloc_req_ready``           alloc       alloc NI      1        no     gated   250   2,230   300    yes
``alloc_rsp_valid``           alloc       alloc NI      1        gated  gated   250   300     2,230  yes
``alloc_rsp_flit``            alloc       alloc NI      66       gated  gated   250   300     2,230  yes
``alloc_tx_ready[VNET_RSP]``  alloc NI    alloc         1        gated  gated   250   300     2,230  yes
``job_valid_vec``             pdma        sched         16       gated  no      250   300     2,230  yes
``job_cost``                  pdma        sched         16 x 12  yes    no      250   150     2,380  yes
``job_admit``                 sched       pdma          16       yes    gated   250   150     2,380  yes
``job_stop``                  pdma        sched         16       yes    gated   250   150     2,380  yes
``pkt_valid``                 pdma        sched         16       no     no      250   350     2,180  yes (R)
``pkt_info``                  pdma        sched         16 x 9   no     no      250   400     2,130  yes (R)
``take_valid``                sched       pdma          1        no     no      250   1,737   793    no
``take_cluster``              sched       pdma          4        no     no      250   1,737   793    no
``dma_flit_valid``            pdma        sched         1        yes    gated   250   150     2,380  yes
``dma_flit``                  pdma        sched         66       yes    gated   250   150     2,380  yes
``dma_flit_ready``            sched       pdma          1        gated  no      250   300     2,230  yes
``event_valid``               sched       pdma          1        gated  gated   250   300     2,230  yes
``job_event``                 sched       pdma          61       no     yes     250   2,480   50     yes
``event_ready``               pdma        sched         1        yes    no      250   150     2,380  yes
``ctrl_to_mesh_la``           ctrl NI     R(0,0)        9        yes    yes     100   150     2,530  yes
``ctrl_to_mesh``              ctrl NI     R(0,0)        73       yes    no      100   150     2,530  yes
``mesh_to_ctrl_credit``       ctrl NI     R(0,0)        4        yes    no      100   150     2,530  yes
``mesh_to_ctrl_la``           R(0,0)      ctrl NI       9        yes    unused  100   150     2,530  yes
``mesh_to_ctrl``              R(0,0)      ctrl NI       73       yes    gated   100   150     2,530  yes
``ctrl_from_mesh_credit``     R(0,0)      ctrl NI       4        yes    no      100   150     2,530  yes
``alloc_to_mesh_la``          alloc NI    R(0,0)        9        yes    yes     100   150     2,530  yes
``alloc_to_mesh``             alloc NI    R(0,0)        73       yes    no      100   150     2,530  yes
``mesh_to_alloc_credit``      alloc NI    R(0,0)        4        yes    no      100   150     2,530  yes
``mesh_to_alloc_la``          R(0,0)      alloc NI      9        yes    unused  100   150     2,530  yes
``mesh_to_alloc``             R(0,0)      alloc NI      73       yes    gated   100   150     2,530  yes
``alloc_from_mesh_credit``    R(0,0)      alloc NI      4        yes    no      100   150     2,530  yes
``tile_out_la``               tile        tile          48 x 9   yes    yes     100   150     2,530  yes
``tile_out_flit``             tile        tile          48 x 73  yes    no      100   150     2,530  yes
``tile_in_credit``            tile        tile          48 x 4   yes    no      100   150     2,530  yes
``fence``                     sched       every tile    16       gated  no      700   300     1,780  yes
``report_credit``             sched       every tile    16       yes    yes     700   150     1,930  yes
``chain_loaded``              every tile  sched         16       gated  no      700   300     1,780  yes
``pwr_ok``                    top         sched, tiles  16       yes    no      700   150     1,930  yes
``rst_n``                     top         every unit    1        yes    reset   700   150     1,930  untimed
APB inputs                    pin         access        54       pin    gated   250   700     1,830  yes
``prdata_o``, ``pready_o``    access      pin           33       yes    pin     250   1,830   700    yes
``pslverr_o``                 access      pin           1        gated  pin     250   1,830   700    yes
``irq_o``                     access      pin           1        yes    pin     250   1,830   700    yes
``axi_req_o``                 pdma        pin           272      yes    pin     250   1,830   700    yes
``axi_rsp_i``                 pin         pdma          146      pin    no      250   700     1,830  yes
``fuse_req_o``                alloc       pin           14       yes    pin     250   1,830   700    yes
``fuse_rsp_i``                pin         alloc         32       pin    yes     250   700     1,830  yes
``scan_req_o``                tile        pin           16 x 18  gated  pin     100   1,980   700    yes
``scan_rsp_i``                pin         tile          16 x 17  pin    no      100   700     1,980  yes
``sram_req_o``                tile        pin           16 x 54  gated  pin     100   1,980   700    yes
``sram_rdata_i``              pin         tile          16 x 32  pin    yes     100   700     1,980  yes
``repair_req_o``              tile        pin           16 x 3   gated  pin     100   1,980   700    yes
``repair_data_i``             pin         tile          16       pin    gated   100   700     1,980  yes
============================  ==========  ============  =======  =====  ======  ====  ======  =====  =======

Four signals are registered at both ends: the lookaheads from the hub's two
endpoints and between tiles, and the report credit. No signal within the
hub is registered at both ends. The small build has the same signals, with 4
clusters and 8 links between tiles. Its hub-to-tile signals have 350 ps of
wire, so their ends share 2,430 ps, and every row is within its bound. Its
take is bounded by the two layouts to 1,360 ps and 1,150 ps, which fits the
2,530 ps of the hub with 20 ps to spare.

The JTAG pins keep the delays of section 2 on ``tck_i``, and the TAP has
half a TCK period of 10,000 ps less those delays. The clocks, ``rst_ni``,
``trst_ni``, ``test_mode_i`` and ``pwr_ok_i`` are cut at the pins (section 3),
and the tile coordinates are constants. None of them is in the table.

Two paths pass through a tile in one cycle. The fence and the power status
reach the cluster pins (``scan_req_o``, ``sram_req_o``, ``repair_req_o``)
through the tile's abort and power gates. After the fence's 300 ps, the
700 ps to the farthest tile, and the pin's 100 ps and 700 ps outside, 980 ps
are left inside the tile, and the tile's layout bounds such a path to
906 ps. The power status also reaches ``chain_loaded`` through the LRC. The
budget of ``chain_loaded`` therefore assumes that each cluster's stage of the
power synchronizer in hw_top is placed beside its tile, because otherwise the
path would cross the long wire twice.

8.3 Signals that miss
---------------------

The signals below cannot meet their share with the logic they have today.

1. The take (``take_valid`` and ``take_cluster``, hw_sched to hw_pdma) in
   the large build. The take leaves hw_sched 1,737 ps into the cycle, and the
   DMA needs 929 ps after it, up to the ring's count of packets left, which
   has 114 ps of slack with no wire (section 5). The 2,666 ps that the two
   ends need exceed the 2,530 ps left by the hub's wire by 136 ps. The take
   is also the middle of a path that crosses two boundaries, because the
   DMA's offer (``pkt_valid``, ``pkt_info``) chooses the take in hw_sched and
   the take returns to the ring's counts in the same cycle. The take should
   be registered at the source in hw_sched, which makes it a registered
   output of 150 ps and leaves the DMA 2,380 ps. The DMA then sees each take
   one cycle later, which changes the protocol in three ways. The DMA's offer
   still shows the taken packet in the cycle after the take, so the
   scheduler must treat that offer as already taken. The DMA must carry out
   a take whose offer it withdrew in the cycle between, because the
   scheduler has already queued the packet's flits, so the assertions that a
   take finds a valid offer (``PdmaTakeWhenValid_A``, ``RingTakeWhenValid_A``)
   must check the offer of the cycle before. Every DMA packet reaches the
   scheduler's skid buffer one cycle later than today, counted from its
   choice, so the weighted-share and job tests must show that heads still
   reach the first cycle of their slots. A register at the sink in hw_pdma
   would need the same protocol changes and keep the long path of hw_sched
   on the hub's wires, so the source is the better place. The RTL is shared,
   so the small build changes too.
2. The release of the fabric reset (``rst_n``, from the reset synchronizer
   in hw_top to every unit). This is not a shortfall of logic. The unit
   constraints cut ``rst_ni`` as a false path, and the synthesis constraints
   cut every reset pin before placement, so the release to the farthest tile
   is timed nowhere. Its budget leaves 1,930 ps for the reset tree and the
   recovery check in the large build. The next constraints should time
   recovery from ``rst_ni`` at each unit with the input delay of that budget
   (850 ps in the large build and 500 ps in the small build) in place of the
   false path.
