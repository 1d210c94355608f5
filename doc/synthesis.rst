=====================================
Haworth-PSN Synthesis and Timing
=====================================

1. Method
=========

The large build of hw_top (``MeshX`` = ``MeshY`` = 4, ``Srams`` = 64,
``FuseRecords`` = 128) is synthesized for the ASAP7 RVT cells and timed at the
slow corner (SS) with the constraints of ``syn/hw_top.sdc``. The fabric clock
``clk_i`` is timed at 360 MHz (2,777 ps) and ``tck_i`` at 50 MHz (20,000 ps).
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
     - 20
   * - APB outputs, ``irq_o``, ``axi_req_o``, ``fuse_req_o``,
       ``scan_req_o``, ``sram_req_o``, ``repair_req_o``
     - ``clk_i`` rising
     - 700
     - -50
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

The minimum delays of the fabric ports are the hold budget between units
(section 8.4). An input may change 20 ps after the clock, and the negative
minimum output delay requires an output to hold for 50 ps after it. The JTAG
probe drives TMS and TDI on the falling edge of TCK and samples TDO, which
the TAP drives on the falling edge, at the next rising edge.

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
   * - Maximum delay 2,777 ps, no hold check
     - TAP request fields (``req_data_q`` of hw_access_cdc_tck) to
       ``clk_i``
     - The four-phase handshake holds the fields stable while the request
       level crosses two synchronizer stages, so they only need to settle
       within one fabric clock, and they never change near the sampling
       edge.
   * - Maximum delay 2,777 ps, no hold check
     - Answer data (``ack_data_q`` of hw_access_cdc_clk) to ``tck_i``
     - The same holds for the answer data while the answer level crosses.
   * - False path
     - ``tck_i`` to the first stage of the request synchronizer
     - Level into a two-flop synchronizer.
   * - False path
     - ``clk_i`` to the first stage of the answer synchronizer
     - Level into a two-flop synchronizer.
   * - False path
     - ``clk_i`` to the first stage of the abort synchronizer
       (``u_abort_sync`` of hw_access_cdc_tck)
     - Fabric reset level of the TCK side into a two-flop synchronizer.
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

``make synth`` (seed 0, its default) and ``SYNTH_SEED=1 make synth`` were
each run once on the RTL before the scheduler's per-cluster answer entries,
with the clock at 2,777 ps, beside other work on the shared machine. Both
passed with no negative setup slack. Their figures are listed below. On the
current RTL ``make synth`` (seed 0) passed once, with 1,629,397 cells and
46.4 ps of worst setup slack in hw_rtr, and the worst endpoint of hw_sched
at 56.8 ps, an entry of the job event queue written from a cluster's window
of uncredited SCAN packets. The tables below were not taken again on it, and
seed 1 was not run on it.

==================================  ========================================  ========================================
Figure                              Seed 0                                    Seed 1
==================================  ========================================  ========================================
Cells                               1,597,035                                 1,598,895
Registers                           383,219                                   383,219
Cell area                           237,904 um2                               238,098 um2
Worst setup slack, ``clk_i``        46.5 ps, hw_pdma                          41.8 ps, hw_sched
Start of the worst path             State of ring 0 (``u_ring.state_q``)      Slot length register
                                                                              (``u_regs.slot_length_q``)
End of the worst path               Answer count of a staging slot            Deficit counter of the host class
                                    (``u_slots.need_q``)                      (``u_drr.deficit_q``)
Endpoints with negative slack       0                                         0
Worst setup slack, ``tck_i``        2,550 ps, answer data into the TAP's      2,549 ps, the same path
                                    status (maximum delay)
Slack, layout estimate              317 ps                                    286 ps
Peak memory                         1.5 GB                                    1.6 GB
Run time                            89 s                                      148 s
==================================  ========================================  ========================================

The slacks of synthesis are taken with ideal clocks and wires by fan-out,
before any repair, and ``make synth`` judges these. The layout estimate adds
wires, the clock tree and the buffers at the ports. In both runs its latest
path runs from a ring's count of packets left in hw_pdma
(``u_ring.takes_left_q``) through the DMA's offer into the deficit counters
of hw_sched (``u_drr.deficit_q``). The estimate is not a timing check, so it
decides neither run.

The cells and worst setup slack of each unit with seed 0 are listed below.
Cells are summed over the instances of a unit, and its slack is the worst of
them. A dash marks a unit without endpoints in that clock.

==============  =========  =========  ===========  ===========
Unit            Instances  Cells      Slack clk    Slack tck
                                      (ps)         (ps)
==============  =========  =========  ===========  ===========
hw_access       1          1,677      1,304        2,550
hw_sched        1          58,687     78.8         \-
hw_pdma         1          48,907     46.5         \-
hw_alloc        1          35,585     130.6        \-
hw_ni           18         269,574    904.3        \-
hw_rtr          16         773,472    172.2        \-
hw_scanhost     16         74,208     1,091        \-
hw_mbist        16         82,480     714.7        \-
hw_bira         16         117,088    622.2        \-
hw_lrc          16         123,216    678.9        \-
hw_hub          1          3          \-           \-
hw_tile         16         12,000     \-           \-
hw_top          1          138        1,245        7,900
Total                      1,597,035
==============  =========  =========  ===========  ===========

The rows of hw_hub and hw_tile count the wrappers' own glue only.

The slack of a unit moves between runs whose sources differ, also where the
unit's own sources do not, and between seeds of synthesis on the same
sources, because each draws another order of the gates. hw_pdma, whose
sources did not change, gave 304.8 ps before the scheduler's answer
allowance and 46.5 ps with it. The two seeds of the current RTL differ by
up to 220 ps in one unit (hw_pdma), and earlier runs differed by up to
443 ps. A margin before placement therefore holds only where it exceeds this
spread, which the slacks of hw_sched, hw_pdma, hw_alloc and hw_rtr do not in
either run. The unit slacks of the two seeds are listed below.

==============  ===========  ===========
Unit            Seed 0       Seed 1
                (ps)         (ps)
==============  ===========  ===========
hw_access       1,304        1,316
hw_sched        78.8         41.8
hw_pdma         46.5         266.9
hw_alloc        130.6        246.2
hw_ni           904.3        1,112
hw_rtr          172.2        85.0
hw_scanhost     1,091        916.4
hw_mbist        714.7        793.7
hw_bira         622.2        591.2
hw_lrc          678.9        873.5
hw_top          1,245        1,292
==============  ===========  ===========

5. Paths
========

The longest paths of the allocator, the DMA and the scheduler were cut in
the RTL, and the clock was not relaxed. A relocated record of the allocator
has its data written in the cycle after its take, so the write enables of
the 4,096-bit fuse shadow do not wait for the find-first of the grant stage
(allocator document, section 4). A staging slot of the DMA joins its list in
the cycle after its allocation, from registers, and the descriptor check's
multiply is split over its two stages (Pattern DMA document, sections 4.2
and 5.3). In the scheduler the host class's offer and the take are
registered (section 8.3). The answer room and allowance of a job packet are
compared from registers for every count, so the DMA's count only selects a
result (Scheduler, sections 6.7 and 6.8).

The worst paths of hw_sched and hw_pdma on the current RTL are listed below
in picoseconds, with their slack in the two seeds of section 4.

================================================================  ======  ======
Path                                                              Seed 0  Seed 1
================================================================  ======  ======
hw_sched, a cluster's window of uncredited SCAN packets           78.8    \-
(``scan_head_q``) to an entry of the job event queue
(``u_jq.mem_q``)
hw_sched, the slot length register (``u_regs.slot_length_q``)     \-      41.8
to a deficit counter of the round robin (``u_drr.deficit_q``)
hw_pdma, a ring's state to a refill need register                 46.5    266.9
(``u_slots.need_q``)
================================================================  ======  ======

A dash marks a path that is not the unit's worst in that seed, whose slack
was not read. Neither hw_sched path has a register cut into it, so their
margins depend on the gate order of each run. The netlist's names do not
show which of the scheduler's operators the seed 1 path passes.

The path from the DMA's offer still crosses the boundary within one cycle,
because the round robin reads ``pkt_valid`` and ``pkt_info`` directly, and
section 8.2 gives its budget. It is the latest path of the layout estimate
with both seeds (section 4). Each end passed its own layout on that budget
(section 6.4).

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
is the kit's 64x256 macro, with a halo of 2 um. The routed netlist of each
unit is then proved equal to its RTL, and the inner stages of the unit's
synthesis guide that search.

6.1 Port constraints
--------------------

Every port of a unit on ``clk_i`` gets the maximum delay of its budget
(section 8) and the minimum delay of the hold budget (section 8.4), 20 ps on
an input and -50 ps on an output. The budgets are kept in one table,
``syn/layout/budgets.txt``, which holds the wire allowances of both builds,
the source and sink budgets of every boundary signal, and the ports of each
laid-out unit that carry the signal. The constraints read the table with Tcl
by the unit's name and build each time the synthesis or the layout tool reads
them, so nothing is generated. A source port gets an output delay of the
cycle less its source budget, and a sink port an input delay of the cycle
less its sink budget. A port bit on several rows takes the tightest delay.
This applies to the hub's NI, whose one layout stands for both the
controller's and the allocator's NI, and to the west and south links of a
tile, which meet the hub's endpoints at tile (0,0). Units without build
parameters take the large build's wires, since their one layout serves both
builds. The constraints stop on a port of a hub unit or of hw_tile that has
no row, and on a boundary whose budgets and wire do not fill the cycle.

Ports between the units of one tile, the tile coordinates and the ports of
the hub's NI that hw_hub ties off keep a maximum delay of 700 ps and the
same minimum delays. The real paths between the tile's units are timed in the
layout of hw_tile. The port delays of each unit in the large build are
listed below, in picoseconds, with the signals that set them. Delays of the
small build differ only on the far wire (section 8.1).

==============  ===============================================  ===============================================
Unit            Input delays                                     Output delays
==============  ===============================================  ===============================================
hw_access       500 register answers, 650 interrupt events,      2,377 register requests, 2,527 lock owner,
                950 APB and reset                                950 APB and ``irq_o``
hw_alloc        500 lock owner, 650 register requests and the    2,527 register answer and interrupt events,
                allocator NI's request flit, valid and answer    2,377 answer flit and valid, 650 request
                ready, 950 fuse answer and reset                 ready, 950 fuse request
hw_ni (hub)     350 mesh links, 500 flits and ready from the     2,377 valid, ready and flits to the scheduler
                scheduler, 650 valid from the scheduler and      and the allocator, 2,527 mesh links, 700 tied
                the allocator's answer, 2,377 the allocator's    ports
                request ready, 700 tied ports, 950 reset
hw_tile         350 mesh links and power status, 800 cluster     2,527 mesh links, 2,277 ``chain_loaded``,
                pins, 950 report credit and reset, 1,100         800 cluster pins, 700 local port (tied)
                fence, 700 coordinates and local port
hw_rtr          350 mesh links, 700 local port and               2,527 mesh links, 700 local port
                coordinates, 950 reset
hw_ni           350 power status, 1,100 fence, 700 tile ports,   700 tile ports
                950 reset
hw_scanhost     800 ``scan_rsp_i``, 700 tile ports, 950 reset    800 ``scan_req_o``, 700 tile ports
hw_mbist        350 power status, 800 ``sram_rdata_i``, 700      800 ``sram_req_o``, 700 tile ports
                tile ports, 950 reset
hw_bira         350 power status, 1,100 fence, 700 tile ports,   700 tile ports
                950 reset
hw_lrc          350 power status, 800 ``repair_data_i``, 950     2,277 ``chain_loaded_o``, 800
                report credit and reset, 700 tile ports          ``repair_req_o``, 700 tile ports
==============  ===============================================  ===============================================

Port delays count from the clock at the unit's flops, because the budget
rule takes the clock trees of two units to be balanced within the skew
allowance of section 8.4. In
layout every port delay refers to the clock pin of one flop of the unit (the
first by name), so that the unit's own clock tree delay is neither charged to
its outputs nor credited to its inputs. Before placement the clock is ideal
and no pin is named.

6.2 Reset release
-----------------

The fabric reset (``rst_ni``) of every unit gets the input delay of its
budget, 950 ps in the large build and 600 ps in the small one, and is timed
as recovery and removal at the reset pins of the unit's flops. The slacks of
both checks are part of the setup and hold slacks of each corner and are
also reported alone. Before placement the reset net is not yet buffered, so
synthesis still times data pins only (section 3). The TAP's reset
(``trst_ni``) stays cut, because it is released by a reset synchronizer in
the TCK domain. hw_access keeps the TAP's delays and the crossing's
exceptions of section 3, and its ``test_mode_i`` is cut as at the top,
because it is static in operation.

6.3 Checks and runs
-------------------

``scripts/check_layout.py`` reads the reports of every unit and fails a unit
on a missing report or field, a line it cannot parse, an unrouted net, a DRC
violation of the router, negative setup, hold, recovery or removal slack at
either corner, or a netlist not proved equal.

``PNR_JOBS`` units are laid out at a time, each on ``NUM_CORES`` cores, and
the largest units start first. ``PNR_SKIP`` names units that a run leaves
out, in both builds. ``make pnr`` lists each of them as not run, and the check
covers the units that were laid out. For example, ``make pnr PNR_SKIP='hw_sched
hw_pdma' PNR_JOBS=2 NUM_CORES=3`` lays out the 14 other units, and ``make pnr
PNR_SKIP='hw_access hw_alloc hw_ni hw_ni_hub hw_rtr hw_scanhost hw_mbist
hw_bira hw_lrc hw_tile'`` lays out hw_sched and hw_pdma of both builds.

``make pnr`` takes each unit's build and name from the third and fourth
parts of its folder (``build/pnr/small/hw_sched``), so ``BUILD`` must be a
single folder name.

6.4 Results
-----------

The small build synthesizes to 359,310 cells whole (section 7), past the
requirements' limit of 40,000 cells for a whole layout, so both builds are
laid out unit by unit.

``make pnr BUILD=build_final PNR_JOBS=3 NUM_CORES=2`` laid out all 18 units
of the current RTL in one run, on the port budgets of section 8 and the hold
budget of section 8.4. It took about 504 s of wall time, with three units at
a time on 2 cores each, while the machine carried other work.
``scripts/check_layout.py`` passed every unit, and the figures are listed
below. Cells count the standard cells of the logic (fill, tap and tie cells
excluded). Slack is in picoseconds, and the recovery and removal slacks are
the worst of both corners. Hold buffers are those that the hold repair
inserted after the clock tree and after global routing. Time is the wall
time of the unit's synthesis, layout and equivalence check, with three units
running at once.

==================  ======  ========  ===  =======  =====  =======  =====  ========  =======  =====  ========  ====
Unit (build)        Cells   Area um2  DRC  WC       WC     BC       BC     Recovery  Removal  Hold   Equal to  Time
                                           setup    hold   setup    hold                      bufs   RTL       (s)
==================  ======  ========  ===  =======  =====  =======  =====  ========  =======  =====  ========  ====
hw_access (small)    2,172     318.4  0    61.5     35.0   163.4    20.9   1,945.4   61.6     91     proved    36
hw_access (large)    2,132     316.5  0    62.8     26.3   163.1    19.9   1,596.4   25.4     76     proved    37
hw_sched (small)    37,449   5,426.3  0    39.3     33.1   146.6    19.5   1,613.3   30.5     440    proved    92
hw_sched (large)    65,796   9,305.0  0    18.1     17.4   143.9    18.1   1,048.4   66.6     603    proved    130
hw_pdma (small)     25,836   5,456.2  0    14.8     27.7   82.1     19.7   1,820.8   24.3     873    proved    69
hw_pdma (large)     53,908   9,583.5  0    16.0     24.8   86.8     19.9   972.4     56.5     1,241  proved    123
hw_alloc (small)    11,398   1,716.6  0    55.0     33.9   154.9    20.3   1,735.3   25.2     189    proved    53
hw_alloc (large)    37,721   5,619.4  0    19.8     25.3   142.0    19.8   1,101.5   32.5     185    proved    112
hw_lrc (small)       8,164   1,223.8  0    47.2     27.6   97.7     21.6   1,921.7   23.9     183    proved    49
hw_lrc (large)       8,120   1,222.8  0    61.0     30.9   105.0    20.8   1,480.5   26.4     206    proved    50
hw_ni               21,565   3,258.7  0    780.5    20.3   878.5    19.4   1,468.9   19.4     490    proved    62
hw_ni (hub)         19,200   2,831.0  0    46.4     28.0   153.9    20.1   1,397.8   24.7     628    proved    57
hw_rtr              57,856   8,351.5  0    38.3     24.1   146.5    18.7   1,322.3   35.1     891    proved    126
hw_scanhost          5,045     759.9  0    1,105.6  33.5   1,188.1  21.9   1,617.2   29.1     172    proved    39
hw_mbist             5,341     803.9  0    1,294.0  28.9   1,701.2  20.5   1,597.8   30.9     217    proved    38
hw_bira              7,294   1,024.3  0    859.3    30.8   916.9    21.4   1,554.5   30.1     103    proved    43
hw_tile (small)     93,164  13,745.0  0    23.5     26.0   96.7     18.6   1,139.5   90.2     864    proved    189
hw_tile (large)     93,249  13,738.4  0    40.5     30.5   99.1     18.3   1,113.2   49.8     825    proved    186
==================  ======  ========  ===  =======  =====  =======  =====  ========  =======  =====  ========  ====

Every net of every unit was routed, with no DRC violation of the router, and
every slack is positive at both corners. Every routed netlist was proved
equal to its RTL. The hold repair inserted buffers in every unit, and the
least hold slack is 17.4 ps (the large build's scheduler at WC). The least setup
slack is that of the small build's DMA at WC (14.8 ps). The release of the
fabric reset meets recovery with at least 972.4 ps, in the large build's
DMA, and removal with at least 19.4 ps, in the tile's NI.

The worst setup path of every unit at WC, as the final timing report of its
layout gives it, is listed below. Every one runs to or from a port. On a
registered output the hold buffers take part of the 250 ps at WC. The
router's flit output in the large build's tile, for example, leaves its
flop 84 ps after the clock, passes the inverter and the port's buffer in
46 ps, and then two hold buffers of about 65 ps in all.

==================  ===================================================================  =========
Unit (build)        Worst setup path at WC                                               Slack (ps)
==================  ===================================================================  =========
hw_access (small)   Owner register (``u_regs.owner_q``) to ``lock_owner_o``              61.5
hw_access (large)   Owner register (``u_regs.owner_q``) to ``lock_owner_o``              62.8
hw_sched (small)    Control flit register (``u_stream.ctrl_out_flit_q``) to              39.3
                    ``tx_flit_o``
hw_sched (large)    Register answer (``u_regs.u_answer.rsp_q``) to ``reg_rsp_o``         18.1
hw_pdma (small)     ``event_i`` to the log's event register (``u_log.event_q``)          14.8
hw_pdma (large)     Stop register of a ring (``u_ring.job_stop_q``) to ``job_stop_o``    16.0
hw_alloc (small)    Register answer (``u_regs.u_answer.rsp_q``) to ``reg_rsp_o``         55.0
hw_alloc (large)    Register answer (``u_regs.u_answer.rsp_q``) to ``reg_rsp_o``         19.8
hw_lrc (small)      ``pwr_ok_i`` to ``chain_loaded_o``                                   47.2
hw_lrc (large)      ``pwr_ok_i`` to ``chain_loaded_o``                                   61.0
hw_ni               ``fence_i`` to ``rx_valid_o``                                        780.5
hw_ni (hub)         Outbound flit register (``u_outbound.out_q``) to ``link_out_o``      46.4
hw_rtr              Output flit register (``out_flit_q``) to ``out_flit_o``              38.3
hw_scanhost         ``abort_i`` to ``scan_req_o``                                        1,105.6
hw_mbist            ``abort_i`` to the sequencer's row register (``u_seq.row_q``)        1,294.0
hw_bira             ``fence_i`` to ``result_valid_o``                                    859.3
hw_tile (small)     Router's output lookahead register (``out_la_q``) to ``out_la_o``    23.5
hw_tile (large)     Router's output flit register (``out_flit_q``) to ``out_flit_o``     40.5
==================  ===================================================================  =========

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

``make gate`` was run once on the current RTL, beside other work on the
shared machine, and passed in 109 s of wall time. Its figures are listed
below.

==================================  ===============================================================
Figure                              Value
==================================  ===============================================================
Cells of the netlist                359,310 (88,379 registers)
Worst setup slack, ``clk_i``        454.0 ps before placement
Peak memory of the synthesis        1.1 GB
Simulated cycles                    23,065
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

The same testbench passed on the RTL as ``top_gate_flow`` in both
simulators, through the test runner with two jobs and without coverage, with
every cycle count equal to those above. Those runs were made on an earlier
RTL and have not been repeated on the current one. Their times are listed
below.

=================  ======  =============================================================
Simulator          Result  Time
=================  ======  =============================================================
Team's simulator   PASS    36 s of wall time with the compile (30 s of processor time)
Verilator          PASS    9.5 s run, after a build of 35 s verilation and 195 s compile
                           on one core
=================  ======  =============================================================

Three copies of a netlist of an earlier RTL, each with one planted fault,
were run with the same command. Each failed the test, as listed below.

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

The budgets below divide the cycle between the two ends of every signal that
crosses a unit boundary. The layout constraints of every unit take their port
delays from them (section 6.1), so a path that leaves one unit and enters
another is timed in both layouts, each for its own share. The glue of hw_hub
and hw_top is not laid out, and its gates fall within the wire allowances.
Signals between the units of one tile are timed in the layout of hw_tile and
are not listed.

8.1 Budget rule
---------------

At each boundary the source's budget, from the clock at its flops to its
output port, and the sink's budget, from its input port to the setup of the
capturing flop, add up to the cycle of 2,777 ps less the wire allowance of
the boundary. The output delay of the source is then the cycle less the
source's budget, and the input delay of the sink is the cycle less the sink's
budget. The clock trees of the units are taken to be balanced at the top, so
both budgets count from the clock at the flops, and the rounding up of the
figures below covers the skew between two trees at the slow corner.

A registered output is given 250 ps. The ASAP7 RVT flops have only an
inverted output (DFFHQNx1 gives 110 ps to 130 ps from the clock to QN at the
slow corner for the loads of a port), so a registered output also passes an
inverter and the port's buffer. Before placement the router's lookahead
outputs (``out_la_o``) took 198 ps in the synthesis step of ``make pnr``,
where an earlier version of this rule allowed 150 ps. A registered input is
given 100 ps, for the port's buffer and 20 ps to 35 ps of setup, and one
whose register loads under an enable is given 150 ps, because the enable's
mux (AO21x1, about 26 ps at WC) comes before the setup. An end
marked gated has at most about four levels of gates between its flop and the
port (a count compare, an enable or a four-entry read mux), and it is given
400 ps. The other end of a signal then takes the rest of the cycle. Where
both ends are registered or gated, the source keeps its own figure and the
sink takes the rest. Where neither end is, the source keeps the delay that
synthesis or a reading of its logic gives it.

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
Tile pin          A pin of hw_top to its tile, and a power              100
                  synchronizer stage to the tile beside it
================  ====================================================  =========

The outside of a pin keeps the 700 ps of section 2, so a unit at a pin takes
the cycle less 700 ps and the wire. The gates of the hub's glue (the OR of
the interrupt events) fall within the hub's allowance.

A budget is met where the layout of each end passes with the port delays
that the budget gives it (section 6.3). Every unit of both builds was laid
out on the current RTL with the delays of the table below and passed
(section 6.4).

8.2 Budgets
-----------

The budgets of every boundary signal of the large build are listed below in
picoseconds. They are the rows of ``syn/layout/budgets.txt``. Out and In tell
whether the signal leaves a flop at the source and enters a flop at the sink,
as read from the RTL of the driving and receiving units. A multi-bit signal
is marked by its worst bits, so the flits into a router are marked no because
the head's destination feeds the route of the bypass. Units are named
without their prefix, R(0,0) is the router of tile (0,0), and the hub's two
NIs are named by their endpoints. The hub units that read ``lock_owner`` are
hw_sched, hw_pdma and hw_alloc. Met is yes where every end passed its layout
with these delays.

============================  ==========  ==========  =======  =====  ======  ====  ======  =====  =========
Signal                        From        To          Bits     Out    In      Wire  Source  Sink   Met
============================  ==========  ==========  =======  =====  ======  ====  ======  =====  =========
``unit_req[HUB_UNIT_SCHED]``  access      sched       48       gated  no      250   400     2,127  yes
``unit_req[HUB_UNIT_PDMA]``   access      pdma        48       gated  no      250   400     2,127  yes
``unit_req[HUB_UNIT_ALLOC]``  access      alloc       48       gated  no      250   400     2,127  yes
``unit_rsp[HUB_UNIT_SCHED]``  sched       access      33       yes    no      250   250     2,277  yes
``unit_rsp[HUB_UNIT_PDMA]``   pdma        access      33       yes    no      250   250     2,277  yes
``unit_rsp[HUB_UNIT_ALLOC]``  alloc       access      33       yes    no      250   250     2,277  yes
``lock_owner``                access      hub units   2        yes    no      250   250     2,277  yes
``sched_irq_event``           sched       access      8        gated  no      250   400     2,127  yes
``pdma_irq_event``            pdma        access      8        yes    no      250   250     2,277  yes
``alloc_irq_event``           alloc       access      8        yes    no      250   250     2,277  yes
``ctrl_tx_valid``             sched       ctrl NI     4        gated  gated   250   400     2,127  yes
``ctrl_tx_flit``              sched       ctrl NI     4 x 66   yes    gated   250   250     2,277  yes
``ctrl_tx_ready``             ctrl NI     sched       4        gated  no      250   400     2,127  yes
``ctrl_rx_valid``             ctrl NI     sched       4        gated  no      250   400     2,127  yes
``ctrl_rx_flit``              ctrl NI     sched       4 x 66   gated  no      250   400     2,127  yes
``ctrl_rx_ready``             sched       ctrl NI     4        yes    gated   250   250     2,277  yes
``alloc_rx_valid[VNET_REQ]``  alloc NI    alloc       1        gated  gated   250   400     2,127  yes
``alloc_rx_flit[VNET_REQ]``   alloc NI    alloc       66       gated  yes     250   400     2,127  yes
``alloc_req_ready``           alloc       alloc NI    1        no     gated   250   2,127   400    yes
``alloc_rsp_valid``           alloc       alloc NI    1        gated  gated   250   400     2,127  yes
``alloc_rsp_flit``            alloc       alloc NI    66       gated  gated   250   400     2,127  yes
``alloc_tx_ready[VNET_RSP]``  alloc NI    alloc       1        gated  gated   250   400     2,127  yes
``job_valid_vec``             pdma        sched       16       gated  no      250   400     2,127  yes
``job_cost``                  pdma        sched       16 x 12  yes    no      250   250     2,277  yes
``job_admit``                 sched       pdma        16       yes    gated   250   250     2,277  yes
``job_stop``                  pdma        sched       16       yes    gated   250   250     2,277  yes
``pkt_valid``                 pdma        sched       16       no     no      250   350     2,177  yes
``pkt_info``                  pdma        sched       16 x 9   no     no      250   400     2,127  yes
``take_valid``                sched       pdma        1        yes    no      250   250     2,277  yes
``take_cluster``              sched       pdma        4        yes    no      250   250     2,277  yes
``dma_flit_valid``            pdma        sched       1        yes    gated   250   250     2,277  yes
``dma_flit``                  pdma        sched       66       yes    gated   250   250     2,277  yes
``dma_flit_ready``            sched       pdma        1        gated  no      250   400     2,127  yes
``event_valid``               sched       pdma        1        gated  gated   250   400     2,127  yes
``job_event``                 sched       pdma        61       no     yes     250   2,377   150    yes
``event_ready``               pdma        sched       1        yes    no      250   250     2,277  yes
``cl_weight``                 sched       pdma        16 x 4   yes    yes     250   250     2,277  yes
``ctrl_to_mesh_la``           ctrl NI     R(0,0)      9        yes    yes     100   250     2,427  yes
``ctrl_to_mesh``              ctrl NI     R(0,0)      73       yes    no      100   250     2,427  yes
``mesh_to_ctrl_credit``       ctrl NI     R(0,0)      4        yes    no      100   250     2,427  yes
``mesh_to_ctrl_la``           R(0,0)      ctrl NI     9        yes    unused  100   250     2,427  yes
``mesh_to_ctrl``              R(0,0)      ctrl NI     73       yes    gated   100   250     2,427  yes
``ctrl_from_mesh_credit``     R(0,0)      ctrl NI     4        yes    no      100   250     2,427  yes
``alloc_to_mesh_la``          alloc NI    R(0,0)      9        yes    yes     100   250     2,427  yes
``alloc_to_mesh``             alloc NI    R(0,0)      73       yes    no      100   250     2,427  yes
``mesh_to_alloc_credit``      alloc NI    R(0,0)      4        yes    no      100   250     2,427  yes
``mesh_to_alloc_la``          R(0,0)      alloc NI    9        yes    unused  100   250     2,427  yes
``mesh_to_alloc``             R(0,0)      alloc NI    73       yes    gated   100   250     2,427  yes
``alloc_from_mesh_credit``    R(0,0)      alloc NI    4        yes    no      100   250     2,427  yes
``tile_out_la``               tile        tile        48 x 9   yes    yes     100   250     2,427  yes
``tile_out_flit``             tile        tile        48 x 73  yes    no      100   250     2,427  yes
``tile_in_credit``            tile        tile        48 x 4   yes    no      100   250     2,427  yes
``fence``                     sched       every tile  16       gated  no      700   400     1,677  yes
``report_credit``             sched       every tile  16       yes    yes     700   250     1,827  yes
``chain_loaded``              every tile  sched       16       gated  no      700   500     1,577  yes
``pwr_ok`` (scheduler)        top         sched       16       yes    no      700   250     1,827  yes
``pwr_ok`` (tile)             top         its tile    1        yes    no      100   250     2,427  yes
``rst_n``                     top         every unit  1        yes    reset   700   250     1,827  yes
APB inputs                    pin         access      54       pin    gated   250   700     1,827  yes
``prdata_o``, ``pready_o``    access      pin         33       yes    pin     250   1,827   700    yes
``pslverr_o``                 access      pin         1        gated  pin     250   1,827   700    yes
``irq_o``                     access      pin         1        yes    pin     250   1,827   700    yes
``axi_req_o``                 pdma        pin         272      yes    pin     250   1,827   700    yes
``axi_rsp_i``                 pin         pdma        146      pin    no      250   700     1,827  yes
``fuse_req_o``                alloc       pin         14       yes    pin     250   1,827   700    yes
``fuse_rsp_i``                pin         alloc       32       pin    yes     250   700     1,827  yes
``scan_req_o``                tile        pin         16 x 18  gated  pin     100   1,977   700    yes
``scan_rsp_i``                pin         tile        16 x 17  pin    no      100   700     1,977  yes
``sram_req_o``                tile        pin         16 x 54  gated  pin     100   1,977   700    yes
``sram_rdata_i``              pin         tile        16 x 32  pin    yes     100   700     1,977  yes
``repair_req_o``              tile        pin         16 x 3   gated  pin     100   1,977   700    yes
``repair_data_i``             pin         tile        16       pin    gated   100   700     1,977  yes
============================  ==========  ==========  =======  =====  ======  ====  ======  =====  =========

Four signals are registered at both ends: the lookaheads from the hub's two
endpoints and between tiles, and the report credit. No signal within the
hub is registered at both ends. The small build has the same signals, with 4
clusters and 8 links between tiles. Its hub-to-tile signals have 350 ps of
wire, so their ends share 2,427 ps and each sink takes 350 ps more than in
the table.

The budgets assume that each cluster's stage of the power synchronizer in
hw_top is placed beside its tile, so the power status reaches its tile over
the wire of a tile pin and the scheduler over the far wire. The JTAG pins keep the delays of section 2 on
``tck_i``, and the TAP has half a TCK period of 10,000 ps less those delays.
The clocks, ``rst_ni``, ``trst_ni``, ``test_mode_i`` and ``pwr_ok_i`` are cut
at the pins of hw_top (section 3), and the tile coordinates are constants.
None of them is in the table.

Two paths pass through a tile in one cycle, and the layout of hw_tile times
both against the delays of its ports. The fence and the power status reach
the cluster pins (``scan_req_o``, ``sram_req_o``, ``repair_req_o``) through
the tile's abort and power gates. After the fence's 400 ps, the 700 ps to the
farthest tile, and the pin's 100 ps and 700 ps outside, 877 ps are left inside
the tile. The power status also reaches ``chain_loaded`` through the LRC's
gate. It arrives 350 ps into the cycle, 100 ps after a registered output, so
``chain_loaded`` is given 100 ps more than a gated output, and 150 ps are left
for the path from the tile's ``pwr_ok_i`` to its ``chain_loaded_o``. The same
path through the LRC alone, on the same port delays, is the worst of hw_lrc,
with 47.2 ps of slack at WC in the small build and 61.0 ps in the large one
(section 6.4). The reports of hw_tile give only the tile's worst path, so
the tile's own figure for it is not listed. It is no less than the tile's
least WC setup slack, 23.5 ps in the small build and 40.5 ps in the large
one.

8.3 The take
------------

When the budgets were drawn, the take (``take_valid`` and ``take_cluster``,
hw_sched to hw_pdma) was the one signal that could not meet its share. It
left hw_sched 1,737 ps into the cycle in the large build, and the DMA needed
929 ps after it, up to a ring's count of packets left, so the two ends
needed 2,666 ps where the hub's wire leaves 2,527 ps. Its path also crossed
two boundaries in one cycle, because the DMA's offer (``pkt_valid``,
``pkt_info``) chose the take in hw_sched and the take returned to the ring's
counts.

The take is now registered at the source in hw_sched (``take_valid_q``,
``take_cluster_q``), and the DMA serves it in the cycle after the choice. The
protocol rules that follow are given in Interface Specification, section
14.8. The table's rows of the take, a registered output of 250 ps that
leaves the DMA 2,277 ps, hold for the current RTL and were not changed. The host
class's offer, also registered now, stays inside hw_sched and has no row.

The layouts of section 6.4 timed the take at both ends with the table's
delays, and both ends passed at WC and BC in both builds. Their reports give
only each unit's worst paths, and none of those is a path of the take, so
the take's own slacks are not listed. They are no less than the least
slacks of hw_sched and hw_pdma in section 6.4.

The same holds for ``cl_weight``, the weights that hw_sched gives hw_pdma,
whose figures at either end are not listed in the reports.

8.4 Hold between units
----------------------

Hold across a boundary is split between its two ends in the same way as
setup. A sink assumes that its inputs change no earlier than 20 ps after the
clock at its own flops, and a source must hold its outputs until 50 ps after
the clock at its flops. The difference of 30 ps is the skew that the top's
clock tree may leave between the flops of two units at the fast corner. The
wire between the units is credited with no delay. The values are the rows
``hold_sink`` and ``hold_skew`` of ``syn/layout/budgets.txt`` and are listed
below in picoseconds.

==================  =====  ======================================================
Value               Time   Reason
==================  =====  ======================================================
Sink assumption     20     Leaves the sink's input paths a short delay to add,
                           because the sinks have most of the cycle for setup
Skew allowance      30     Budget of the top's clock tree between the flops of
                           two units at BC, where insertion delays are shortest
Source hold         50     A registered ASAP7 output changes 40 ps to 45 ps after
                           its clock at BC (DFFHQNx1 clock to QN 32 ps to 34 ps,
                           then the inverter and the port's buffer), so a
                           registered output needs a few hold buffers at most
                           and still meets its 250 ps at WC
==================  =====  ======================================================

Every input port of a unit on ``clk_i`` gets a minimum input delay of 20 ps,
and every output port a minimum output delay of -50 ps. An output's hold
check requires its arrival to be no less than the negative of that delay, so
the negative value makes the source hold for 50 ps. A positive minimum
output delay would be met by every path and would check nothing. As with the
maximum delays, the port delays refer to the clock pin of one flop of the
unit.

A path that runs from an input port to an output port without a register,
such as the tile's power status to ``chain_loaded_o``, has its hold check
cut in the layout constraints. It only passes the hold of its source on to
the next sink, and the skew between those two is already counted once, so
any delay of its own is enough. Checked against both port delays, it would
have to add the skew allowance a second time, which the tile's path from
``pwr_ok_i`` to ``chain_loaded_o`` cannot do within its setup budget.

The layout of each unit times these delays at WC and BC after the clock
tree is built, and its hold repair adds delay cells where an output changes
too early or an input path is too short, with a margin of 20 ps
(``HOLD_SLACK_MARGIN``). The paths between the units of one tile are timed
in the layout of hw_tile, against the tile's own clock tree. The skew
allowance is a requirement on the clock tree of hw_top, which is not laid
out, so no step checks it yet. The registers in the glue of hw_top (the
reset and power synchronizers) are not laid out either, so their outputs are
not checked against the source's 50 ps. ``make synth`` times setup only.
