==========================================
Haworth-PSN Interface Specification
==========================================

1. Design
=========

Haworth-PSN is a packetized scan and memory-repair fabric. A mesh of
virtual-channel routers connects one tile per cluster with a hub at router
(0,0). The hub holds the host interfaces (JTAG and APB), the test scheduler,
the pattern DMA and the spare allocator. Each tile holds the cluster's network
interface (NI), scan host, MBIST controller, redundancy analyser (BIRA) and
local repair cache (LRC). The clusters' SRAMs, SRAM wrappers and scan chains
lie outside the block in each cluster's switched power domain and are reached
over per-cluster pins.

This document specifies what is seen at the ports and registers of hw_top and
at the interfaces between units. The mailbox between the LRCs and the
allocator is specified in the Mailbox Protocol document.
Unit documents add the internal design of each unit.

2. Builds
=========

The two builds come from the same RTL and are chosen by parameters of hw_top.
The following table lists them.

============================  ==============  ==============
Parameter                     Large           Small
============================  ==============  ==============
``MeshX`` x ``MeshY``         4 x 4           2 x 2
Clusters                      16              4
``Srams`` per cluster         64              16
``FuseRecords`` (32 bits)     128 (4,096 b)   32 (1,024 b)
============================  ==============  ==============

Every struct in ``hw_pkg`` is sized for the large build. Fields that the small
build does not use are driven to zero and ignored on input. Cluster ``c`` sits
at router ``(x, y)`` with ``c = y * MeshX + x``.

3. Top-level ports
==================

All ports except the JTAG pins are synchronous to ``clk_i``. Per-cluster ports
are packed arrays indexed by cluster. The ports of hw_top are listed below.

==================  ====  ========================  ===============================================
Port                Dir   Type                      Description
==================  ====  ========================  ===============================================
``clk_i``           in    logic                     Fabric clock, 360 MHz
``rst_ni``          in    logic                     Fabric reset, asynchronous assert
``test_mode_i``     in    logic                     Scan test mode, bypasses reset synchronizers
``tck_i``           in    logic                     JTAG clock, up to 50 MHz
``trst_ni``         in    logic                     JTAG reset, asynchronous assert
``tms_i``           in    logic                     JTAG mode select
``tdi_i``           in    logic                     JTAG data in
``tdo_o``           out   logic                     JTAG data out, changes on falling TCK
``tdo_oe_o``        out   logic                     TDO drive enable (Shift-DR or Shift-IR)
``psel_i``          in    logic                     APB4 select
``penable_i``       in    logic                     APB4 enable
``pwrite_i``        in    logic                     APB4 write
``paddr_i``         in    logic [11:0]              APB4 byte address
``pwdata_i``        in    logic [31:0]              APB4 write data
``pstrb_i``         in    logic [3:0]               APB4 strobes (a write needs all four)
``pprot_i``         in    logic [2:0]               APB4 protection (ignored)
``prdata_o``        out   logic [31:0]              APB4 read data
``pready_o``        out   logic                     APB4 ready
``pslverr_o``       out   logic                     APB4 error
``axi_req_o``       out   ``axi_req_t``             AXI4 master requests, 128-bit data
``axi_rsp_i``       in    ``axi_rsp_t``             AXI4 master responses
``irq_o``           out   logic                     Level interrupt
``fuse_req_o``      out   ``fuse_req_t``            Fuse macro strobe and fields
``fuse_rsp_i``      in    ``fuse_rsp_t``            Fuse macro read data
``pwr_ok_i``        in    logic [C-1:0]             Cluster power good, asynchronous
``scan_req_o``      out   ``scan_req_t`` [C-1:0]    Scan port to the cluster's 16 chains
``scan_rsp_i``      in    ``scan_rsp_t`` [C-1:0]    Scan port from the chains
``sram_req_o``      out   ``sram_req_t`` [C-1:0]    SRAM test bus
``sram_rdata_i``    in    logic [C-1:0][31:0]       SRAM test bus read data
``repair_req_o``    out   ``repair_req_t`` [C-1:0]  Repair chain shift, data and update
``repair_data_i``   in    logic [C-1:0]             Repair chain return
==================  ====  ========================  ===============================================

``C`` is the number of clusters. While the fabric is in reset, and from the
second rising edge of ``clk_i`` after ``pwr_ok_i[c]`` falls until the second
edge after it rises, every output of cluster ``c`` is driven to zero. A change
of ``pwr_ok_i[c]`` that meets the synchronizer's setup window can take effect
one edge later. An SRAM operation or a scan shift can therefore still reach the
cluster at the first two edges after the fall. The synchronizer leaves reset
low, so the outputs stay at zero for two edges after the fabric reset ends.

3.1 Scan port
-------------

A shift takes place at a rising edge of ``clk_i`` where ``scan_req_o.shift``
and ``scan_rsp_i.ready`` are both high. At that edge chain ``k`` loads
``scan_req_o.data[k]`` into its first cell and every cell moves one place
towards the last. ``scan_rsp_i.data[k]`` shows the last cell of chain ``k``
before the shift and is sampled at the same edge. A capture takes place at an
edge where ``scan_req_o.capture`` and ``scan_rsp_i.ready`` are both high.
``shift`` and ``capture`` are never high together. The cluster may hold
``ready`` low for any number of cycles.

3.2 SRAM test bus
-----------------

One operation is issued at each edge where ``sram_req_o.req`` is high. Word
``(row, col)`` of SRAM ``sram`` is written with ``wdata`` when ``write`` is
high, and read otherwise. The read data of a read sampled at edge ``n`` is
sampled by the block from ``sram_rdata_i`` at edge ``n + L``, where ``L`` is
the read latency of 1 to 4 cycles given in the MBIST run command and matched
to the cluster's SRAMs. ``test_en`` is high for the whole of an MBIST run
that issues operations. The repair chain never shifts or updates in a cycle
with ``test_en`` high (section 8.7). SRAM words are 32 bits. A physical column is the pair (bit, column address),
numbered ``{bit[4:0], col[2:0]}``.

3.3 Repair chain
----------------

The repair chain passes through every SRAM wrapper of the cluster in SRAM
order, 40 bits per wrapper, laid out as ``repair_word_t`` (section 6.1). At
each edge where ``repair_req_o.shift`` is high, ``repair_req_o.data`` enters
the chain. A pulse of ``repair_req_o.update`` copies every wrapper's shift
register into its active repair register. The word of the last SRAM is
shifted first, most significant bit first.

3.4 Fuse macro
--------------

The digital interface of the fuse macro takes one access at a time, a read
of a 32-bit record or the program pulse of one bit. The block times every
access with ``fuse_req_o.strobe``, and the macro has no handshake. The
fields of ``fuse_req_t`` and ``fuse_rsp_t`` are listed below.

=========================  ===  ========================================================
Field                      Dir  Description
=========================  ===  ========================================================
``fuse_req_o.strobe``      out  Read strobe (``write`` low) or program pulse (``write``
                                high), high for the whole of its time
``fuse_req_o.write``       out  Program (high) or read (low)
``fuse_req_o.record``      out  Record, below ``FuseRecords``
``fuse_req_o.bit_index``   out  Bit of the record to blow, held but unused in a read
``fuse_rsp_i.rdata``       in   Record read, valid from the cycle after the last cycle
                                of a read strobe until the next strobe rises
=========================  ===  ========================================================

An access has a setup cycle, ``N`` strobe cycles and a hold cycle.
``write``, ``record`` and ``bit_index`` take their values in the setup cycle,
in which ``strobe`` is low, and keep them through the strobe cycles and the
hold cycle, in which ``strobe`` is low again. In a read ``N`` is the read
strobe time, and the block samples ``rdata`` at the end of the hold cycle. In
a write ``N`` is the program pulse time, and the pulse blows bit
``bit_index`` of record ``record``. A blown bit reads as one, and a blank
record reads as zero. After a program pulse, ``strobe`` stays low for at
least the recovery time before the next strobe rises, and after a read
strobe for at least 2 cycles. The times are counted in ``clk_i`` cycles and
set by ``ALLOC_FUSE_TIMING`` (section 13.4). The macro's limits are given in
the next table.

=======================  =========  =======  ============================================
Time                     Minimum    Maximum  Outcome of an access below the minimum
=======================  =========  =======  ============================================
Read strobe              4          63       ``rdata`` undefined for that read
Program pulse            24         63       Bit weak: it may read back blown or unblown
Recovery after a pulse   6          15       The next access is not guaranteed: a read
                                             returns undefined data, a pulse leaves its
                                             bit weak
Setup and hold           1 each     --       Undefined access
=======================  =========  =======  ============================================

The maximum of the read strobe and of the program pulse is the longest
strobe that the macro allows. The maximum of the recovery is the longest
that the macro needs, and the strobe may stay low for any longer time. A
weak bit is blown for good by a later pulse of at least the minimum time. A
pulse never clears a bit.

``strobe`` is low while the fabric is in reset, and a fabric reset during a
pulse ends the pulse at once, so a cut pulse may leave its bit weak. After
the reset ends, the block keeps ``strobe`` low for at least the longest
recovery (15 cycles) before the first strobe of the boot read, so a cut
pulse is followed by a full recovery however short the reset. The macro
keeps its contents through every reset.

4. Clocks and resets
====================

``clk_i`` clocks all logic except the TAP. APB uses ``clk_i`` as PCLK.
``tck_i`` clocks the TAP and its data registers only. The only crossing
between them is the TAP's fabric-access request (section 9.3).
``pwr_ok_i`` bits are synchronized with two flops before use.

The effect of each reset alone is listed below.

============  ================================================================
Reset         Effect
============  ================================================================
``rst_ni``    Resets all ``clk_i`` logic through a synchronizer in hw_top. APB
              holds ``pready_o`` low and the AXI master, fuse interface and
              cluster outputs are idle while it is asserted. The TAP is not
              reset. A JTAG access in flight is answered ABORTED and never
              executed. The ownership lock is freed and all staging cleared.
``trst_ni``   Resets the TAP controller, its instruction register (to
              IDCODE) and the TAP's sticky status. It never clears the
              request register or the request level of an access in flight.
              The fabric is not affected.
``pwr_ok_i``  A fall drives its cluster's outputs to zero from the second
              edge after it (section 3) and fences the cluster's scan and
              MBIST traffic. It resets nothing in the block.
============  ================================================================

``test_mode_i`` must be held static while the block runs. With it high the
block works as in functional mode, except that ``rst_ni`` reaches the flops
of ``clk_i`` and the fabric-reset flops of the TCK side without
synchronizers. The release of ``rst_ni`` must then meet the recovery and
removal times of those flops in both clock domains. A pulse of ``rst_ni``
that contains no rising TCK edge is a fabric reset like any other. Its
effect on a JTAG access is given in section 9.3.

Clock gates use the wrapper hw_clk_gate, which no unit instantiates in this
release. Its output is ``clk_i AND (en_i OR test_en_i)``, with the enable
taken by a latch that is open while ``clk_i`` is low, so the gated clock
never glitches.

5. Network
==========

5.1 Flits
---------

A flit has 72 bits, laid out as ``flit_t``: 8 bits of link control
(``flit_ctrl_t``) and a 64-bit payload. The link control holds the flit type,
the virtual network, the VC within the virtual network and an error bit. A
packet has 1 to 9 flits. Its first flit is a head (or head-tail for a
one-flit packet), its last a tail.

The head payload is laid out as ``head_t``, as follows.

=========  ============  ========================================================
Bits       Field         Meaning
=========  ============  ========================================================
[63:58]    ``dst``       Destination endpoint ``{x, y, port}``
[57:52]    ``src``       Source endpoint
[51:47]    ``mtype``     Message type (``msg_type_e``)
[46:43]    ``len``       Packet length in flits, 1 to 9
[42:35]    ``tag``       Tag, echoed by the answer (sequence number on REQ and RSP)
[34:32]    ``la_port``   Output port at the receiving router, written by the sender
[31:0]     ``fields``    Message fields
=========  ============  ========================================================

5.2 Endpoints and virtual networks
----------------------------------

An endpoint is ``(x, y, port)``. Port ``EP_CLUSTER`` selects the tile NI of
router ``(x, y)``. At ``(0,0)`` port ``EP_CTRL`` selects the controller NI,
on the router's west port, and ``EP_ALLOC`` the allocator NI, on its south
port. The four virtual networks and their traffic are given below.

==========  =====================  ===============================================
VNET        Direction              Messages
==========  =====================  ===============================================
CTRL (0)    controller to cluster  ``REG_WR``, ``REG_RD``, ``MBIST_RUN``, ``LRC_CMD``
CTRL (0)    cluster to controller  ``COMPL``, ``RD_DATA``, ``CREDIT``, ``HEARTBEAT``,
                                   ``MBIST_FAIL``, ``SCAN_RESULT``, ``LRC_REPORT``
SCAN (1)    controller to cluster  ``SCAN_SETUP``, ``SCAN_DATA``
REQ (2)     LRC to allocator       ``SPARE_REQ``
RSP (3)     allocator to LRC       ``SPARE_GRANT``, ``SPARE_REFUSE``, ``BOOT_RECORD``,
                                   ``BOOT_END``
==========  =====================  ===============================================

5.3 Links
---------

Each direction of a link carries ``link_la_t`` and ``link_flit_t``
downstream and ``link_credit_t`` upstream. All three are driven from flops,
and nothing on a link input reaches a link output of the same unit in the
same cycle. Every input VC buffer holds 4 flits.

Every flit is announced by a lookahead, valid exactly one cycle before the
flit, with the fields below. A lookahead is never sent without its flit in
the next cycle.

=========  ============  =============================================================
Bits       Field         Meaning
=========  ============  =============================================================
[8]        ``valid``     A flit follows in the next cycle
[7:6]      ``ftype``     Flit type of that flit
[5:4]      ``vnet``      Virtual network of that flit
[3]        ``vc``        VC of that flit within its virtual network
[2:0]      ``port``      Output port of that flit at the receiving router (``port_e``)
=========  ============  =============================================================

The lookahead's ``ftype``, ``vnet`` and ``vc`` equal those of its flit. For a
head, ``port`` is the XY route at the receiving router, and the head's
``la_port`` field carries the same value. Every body and tail carries the
port of its head. A sender whose receiver is an endpoint sends port LOCAL,
and an endpoint ignores the lookahead it receives. An NI that injects into
its router computes the route at that router itself.

The upstream side keeps one credit counter per downstream VC, starting at 4
after reset, and sends a flit only with a credit. A credit names the VC
(``{vnet, vc}``) whose buffer entry was freed, or which a bypassed flit would
have used. A router sets the credit flop in the cycle in which it grants the
flit the switch, which for a bypassed flit is the cycle of its lookahead's
grant, one cycle before the flit leaves the link register. The credit is on
the wire the next cycle. The upstream side may spend an arriving credit in
the cycle after it arrives (a router) or in the cycle it arrives (an NI).

A downstream VC is given to a new packet only after the previous packet's
tail has been sent and all 4 credits of that VC are back. Packets therefore
never share a VC buffer, and flits of two packets never interleave within a
VC. An input that is not connected has lookahead ``valid``, flit ``valid``
and credit ``valid`` tied low.

5.4 Routing and order
---------------------

Routing is XY: a packet first moves east or west until its ``x`` matches,
then north (``y`` increasing) or south, and at its router leaves by the
local port for ``EP_CLUSTER``, the west port for ``EP_CTRL`` and the south
port for ``EP_ALLOC``. The route at each router is computed one hop ahead
and carried in the lookahead.

Packets of one source, destination and virtual network are delivered in the
order in which they were sent. XY routing fixes their path, but a later
packet on the other VC could otherwise pass an earlier one that waits for a
downstream VC. Three rules keep the order:

* In a router, flits of one VC leave in the order in which they arrived. A
  flit whose lookahead loses is buffered, and every later flit of its VC is
  buffered behind it.
* In a router, a head may take a downstream VC only when every older head of
  the same virtual network in the same input port, bound for the same output
  port, has left the router. Age is the order of arrival of the heads'
  lookaheads at the input.
* An NI delivers inbound packets of one virtual network to its clients in the
  order in which their heads arrived, and injects packets of one virtual
  network in queue order. The controller NI, which may have two SCAN packets
  open at once on the two SCAN VCs, sends their heads in the order in which
  the scheduler handed them over.

The router test checks the order per source, destination and virtual network.

5.5 Router pipeline
-------------------

The router follows the optimized pipeline of On-Chip Networks (router
pipeline, Pipeline Optimizations), with lookahead routing, VC selection from
free-VC queues kept per output and virtual network, speculative switch
allocation and lookahead bypass. A flit whose lookahead wins switch
allocation while the flit is on the link goes straight to switch traversal
and spends 2 cycles per hop. A flit whose lookahead loses is buffered and
spends 4 cycles per hop (buffer write, switch allocation, switch traversal,
link traversal) at zero load. The router document gives its internals.

6. Messages
===========

6.1 Message types
-----------------

The message types, their lengths and the fields of their heads are listed
below. Structs are in ``hw_pkg``.

==================  =====  ======  ========================  =====================================
Type                Code   Flits   Head fields               Body
==================  =====  ======  ========================  =====================================
``REG_WR``          01     2       ``reg_cmd_fields_t``      Tail bits [31:0]: write data
``REG_RD``          02     1       ``reg_cmd_fields_t``      none
``MBIST_RUN``       03     1       ``mbist_run_fields_t``    none
``LRC_CMD``         04     1       ``lrc_cmd_fields_t``      none
``SCAN_SETUP``      08     1       ``scan_setup_fields_t``   none
``SCAN_DATA``       09     2-9     zero                      one ``scan_slice_t`` a flit
``SPARE_REQ``       10-14  1       Mailbox Protocol          none
``COMPL``           18     1       ``compl_fields_t``        none
``RD_DATA``         19     1       read data                 none
``CREDIT``          1A     1       ``credit_fields_t``       none
``HEARTBEAT``       1B     1       bits [1:0]: ``unit_e``    none
``MBIST_FAIL``      1C     2       ``mbist_fail_fields_t``   Tail bits [31:0]: failing bits
``SCAN_RESULT``     1D     1       ``scan_result_fields_t``  none
``LRC_REPORT``      1E     1       ``lrc_report_fields_t``   none
==================  =====  ======  ========================  =====================================

A CTRL packet to a cluster has at most 2 flits. Messages from a cluster to
the controller carry ``dst = (0,0,EP_CTRL)``, ``src`` the cluster's endpoint
and the tag of the command they answer. ``HEARTBEAT`` and ``CREDIT`` carry
tag zero.

The fields of these structs, of the scan slice and of the repair chain word
are given below. Every field not listed is zero on output and ignored on
input.
The DMA sends the unused bits of a scan slice as the pattern data holds them,
and the scan host ignores them.

==========================  =======  ===================  ==========================================
Struct                      Bits     Field                Meaning
==========================  =======  ===================  ==========================================
``reg_cmd_fields_t``        [11:0]   ``addr``             Cluster register byte address
``mbist_run_fields_t``      [5:0]    ``sram``             SRAM
                            [9:6]    ``row_bits``         Row address bits
                            [11:10]  ``col_bits``         Column address bits
                            [13:12]  ``algo``             0 March C-, 1 checkerboard, 2 programmed
                            [15:14]  ``latency_m1``       Read latency ``L`` minus 1
``mbist_fail_fields_t``     [2:0]    ``col``              Column address
                            [12:3]   ``row``              Row address
                            [18:13]  ``sram``             SRAM
``scan_result_fields_t``    [15:0]   ``pattern``          Pattern number
                            [27:16]  ``fail_bits``        Failing bits, saturating at 4,095
                            [30]     ``credit``           SCAN credit of the packet (section 7)
                            [31]     ``fail``             Pattern failed
``compl_fields_t``          [15:0]   ``info``             Section 6.2
                            [18:16]  ``status``           ``status_e`` (section 6.3)
                            [20:19]  ``unit``             0 REGS, 1 SCAN, 2 MBIST, 3 LRC
``credit_fields_t``         [3:0]    ``ctrl``             CTRL credits returned
                            [7:4]    ``scan``             SCAN credits returned
``lrc_cmd_fields_t``        [3:0]    ``op``               Operation (section 8.7)
``lrc_report_fields_t``     [2:0]    ``event_code``       Event (section 8.7)
                            [15:8]   ``seq``              Sequence number
                            [21:16]  ``sram``             SRAM
                            [24:22]  ``reason``           Refusal reason
``scan_slice_t``            [15:0]   ``stimulus``         Stimulus bit of chain ``k`` at bit ``k``
                            [31:16]  ``expected``         Expected bit of chain ``k``
                            [47:32]  ``mask``             Compare enable of chain ``k``
                            [63:48]  ``spare``            Unused
``repair_word_t``           [9:0]    ``row0``             Row replaced by spare row 0
                            [10]     ``row0_en``          Spare row 0 enabled
                            [20:11]  ``row1``             Row replaced by spare row 1
                            [21]     ``row1_en``          Spare row 1 enabled
                            [29:22]  ``col0``             Physical column replaced by spare column 0
                            [30]     ``col0_en``          Spare column 0 enabled
                            [38:31]  ``col1``             Physical column replaced by spare column 1
                            [39]     ``col1_en``          Spare column 1 enabled
==========================  =======  ===================  ==========================================

6.2 Commands and their answers
------------------------------

Each CTRL command to a cluster goes to one unit, which answers it with
exactly one final message. The unit of a command, its final answer and the
number of answers it can cause are given below.

==================  ========  =========================  ===============
Command             Unit      Final answer               Answers at most
==================  ========  =========================  ===============
``REG_WR``          REGS      ``COMPL``                  1
``REG_RD``          REGS      ``RD_DATA`` or ``COMPL``   1
``MBIST_RUN``       MBIST     ``COMPL``                  9
``LRC_CMD``         LRC       ``COMPL``                  1
malformed           REGS      ``COMPL`` status ERROR     1
==================  ========  =========================  ===============

A CTRL packet whose type is not one of the four commands, or whose length
does not match its type (``REG_WR`` 2 flits, the others 1), is malformed. It
is a command of unit REGS with one answer whatever its type (section 7). It
is answered by a ``COMPL`` with unit REGS and status ERROR and counted in
``NI_UNKNOWN``.

An ``MBIST_RUN`` sends one ``MBIST_FAIL`` for each of the first 8 failing
words of the run, then its ``COMPL``. A ``REG_RD`` of an unmapped or refused
address is answered by ``COMPL`` with status ERROR instead of ``RD_DATA``.
The ``info`` field of a ``COMPL`` carries the MBIST failing-word count
(saturating at 65,535) or zero.

Every answer to a SCAN packet has unit SCAN, whatever the packet's type and
length. A ``SCAN_SETUP`` causes at most one answer (a ``COMPL`` with status
ERROR when it ends a run in progress). One that is longer than 1 flit is
taken as a set-up, and its further flits are dropped without an answer. A
``SCAN_DATA`` packet causes at most 8 answers, one ``SCAN_RESULT`` for each
pattern whose unload window ends in it. A SCAN packet of any other type is
dropped and answered by one ``COMPL`` with status ERROR. ``CREDIT`` and
``HEARTBEAT`` messages are consumed by the scheduler and are not answers.
``LRC_REPORT`` is sent by the LRC on its own (section 8.7) and is not an
answer either. It is queued in the completion queue in an entry that the
scheduler keeps for the sending cluster (section 7).

6.3 Status codes
----------------

``status_e`` takes the values OK (0), FAIL (1, the test found failures),
ERROR (2, bad command or field), FENCED (3), ABORTED (4, power fell or reset)
and BUSY (5, the command could not start because the unit it depends on
stayed busy, section 8.4).

7. End-to-end flow control
==========================

The controller sends a packet to a cluster only while it holds an end-to-end
credit for that cluster's inbound queue: 4 credits for CTRL packets and 4 for
SCAN packets, counted in packets. Credits return in ``CREDIT`` messages
from the NI, each of which can carry several, and the credits of some SCAN
packets return in a ``SCAN_RESULT``:

* A CTRL credit is returned when the command leaves the NI's CTRL queue for
  its unit's one-deep command buffer.
* A SCAN credit is returned when the scan host reports the packet as
  processed, which it does only after it has handed to the NI every
  ``SCAN_RESULT`` and ``COMPL`` that the packet caused. When the packet's last
  slice ends a window ``k >= 1`` (section 8.3), the ``SCAN_RESULT`` of that
  window is the packet's last answer. It carries the credit in its
  ``credit`` field, and no ``CREDIT`` message counts it. Otherwise the
  credit goes in a ``CREDIT`` message.

The NI places a ``CREDIT`` message in its outbound CTRL queue behind every
message that its units handed over before the credit became due, and CTRL
order from one source is kept (section 5.4). When the controller sees a SCAN
credit, all answers of that packet have therefore arrived. The controller
takes a ``SCAN_RESULT`` with ``credit`` set as the answer followed by a
credit of one SCAN packet, and queues the answer with ``credit`` clear.
Carrying the credit in the result keeps a data packet with chains of 2 cells
at 4 one-flit messages to the controller, whose CTRL input carries at most 2
one-flit messages every 5 cycles (Scan Broadcast, section 9.3).

The controller reserves room in its completion queue for every answer that a
packet can cause (section 6.2) before it injects the packet. A reservation is
released by each answer as it arrives, and its remainder when the final
answer (commands) or the credit (SCAN packets) arrives. It keeps at most one
command outstanding per unit of a cluster. A command is outstanding from
injection until its final answer arrives.

``LRC_REPORT`` messages have their own flow control. Besides the entries for
answers, the completion queue holds one report entry for each cluster, which
no answer uses. Each LRC holds one report credit, which it has after reset.
It sends a report only while it holds the credit and gives the credit up
with the report. The report fills its cluster's report entry. When a host
removes that report from the queue (``CQ_POP``), the scheduler pulses the
cluster's ``report_credit`` line for one cycle, in the cycle after the pop,
and the LRC holds the credit again from the next cycle. Every report
therefore finds room and none is dropped, a cluster has at most one report
in the queue, and its reports never take the room of another cluster's
answers. Further reports wait in the LRC (section 8.7).

A message that finds no reservation is counted in ``SCHED_STATUS[15:8]``.
That is an answer for which no command or SCAN packet is outstanding, a
message from a source that is not a cluster of the build, a message of
another type, and an ``LRC_REPORT`` that arrives while its cluster's report
entry is in use. Such a message is queued in an answer entry only while more
than 9 answer entries are free, and is otherwise dropped and counted in
``SCHED_STATUS[23:16]``. Both counts saturate at 255 and stay zero while
every cluster follows this section and no job's scan run is aborted
(section 10.3). No ``LRC_REPORT`` that a cluster sends
with its credit is counted or dropped.

8. Cluster tile
===============

8.1 Interfaces between the NI and the units
-------------------------------------------

The NI hands CTRL commands to a one-deep command buffer in each unit and
takes the units' messages. The interfaces inside a tile are listed below.
Every handshake is valid and ready, with valid held and data stable until
ready.

==========================  ======  ======================  ===============================================
Signal                      Dir     Type                    Description
==========================  ======  ======================  ===============================================
``cmd_valid_o[u]``          NI out  logic [3:0]             Command for unit ``u`` (MBIST, LRC)
``cmd_ready_i[u]``          NI in   logic [3:0]             Unit's command buffer is free
``cmd_o``                   NI out  ``cmd_t``               Command, shared by all units
``msg_valid_i[u]``          NI in   logic [3:0]             Message from unit ``u``
``msg_ready_o[u]``          NI out  logic [3:0]             NI takes the message
``msg_i[u]``                NI in   ``msg_t`` [3:0]         Message to the controller
``rx_valid_o[v]``           NI out  logic [3:0]             Inbound stream of VNET ``v`` (SCAN, RSP used)
``rx_ready_i[v]``           NI in   logic [3:0]
``rx_flit_o[v]``            NI out  ``pkt_flit_t`` [3:0]    Whole packets, head first, in arrival order
``tx_valid_i[v]``           NI in   logic [3:0]             Outbound stream of VNET ``v`` (REQ used)
``tx_ready_o[v]``           NI out  logic [3:0]
``tx_flit_i[v]``            NI in   ``pkt_flit_t`` [3:0]    Whole packets, head payload fully formed
``scan_release_i``          NI in   logic                   Scan host finished one SCAN packet whose
                                                            credit no ``SCAN_RESULT`` carries (section 7)
``reg_req_o``               NI out  ``reg_req_t``           Cluster register access, unit on addr[11:8]
``reg_rsp_i[u]``            NI in   ``reg_rsp_t`` [3:0]     Answer, the cycle after the request
``fence_i``                 NI in   logic                   Fence from the scheduler
``pwr_ok_i``                NI in   logic                   Synchronized cluster power good
``abort_o``                 NI out  logic                   Abort to the scan host and MBIST
==========================  ======  ======================  ===============================================

The NI itself answers ``REG_WR`` and ``REG_RD`` (unit REGS) by a register
access on ``reg_req_o``. The addressed unit returns ``reg_rsp_i`` in the next
cycle and sets ``error`` for an unmapped address or a write it refuses. A
unit refuses writes to its programming registers while it runs. In hub mode
(parameter ``HubMode``) the same module serves the controller and the
allocator. It then passes CTRL and all other virtual networks to and from its
client streams unchanged and sends no credits.

8.2 Cluster register map
------------------------

Cluster register addresses are 12-bit byte addresses. Bits [11:8] select the
unit (0 NI, 1 scan host, 2 MBIST, 3 LRC) and bits [7:0] the register. The
registers seen by the controller are listed below. Unlisted addresses are
unmapped.

=========  =====================  ====  ===================================================
Address    Name                   Type  Contents
=========  =====================  ====  ===================================================
0x000      ``NI_ID``              RO    [3:0] cluster, [7:4] x, [11:8] y
0x004      ``NI_STATUS``          RO    [0] pwr_ok, [1] fenced, [2] abort
0x008      ``NI_UNKNOWN``         RO    Count of unknown message types received
0x00C      ``NI_SCRATCH``         RW    Scratch
0x100      ``SCAN_STATUS``        RO    [0] busy, [1] waiting for data
0x104      ``SCAN_PATTERNS``      RO    Patterns completed in the current or last run
0x108      ``SCAN_FAILS``         RO    Failing patterns in the current or last run
0x140+8i   ``SCAN_LOG[i]``        RO    Failing pattern i of 8: word 0 [15:0] pattern,
                                        [19:16] chain, [30:20] cell; word 1 [11:0] fail bits
0x200      ``MBIST_STATUS``       RO    [0] busy, [3:1] last status
0x204      ``MBIST_FAILS``        RO    Failing words in the current or last run
0x240+4i   ``MBIST_PROGRAM[i]``   RW    March element i of 16, refused while busy
0x280+8i   ``MBIST_LOG[i]``       RO    Failing word i of 8: word 0 ``mbist_fail_fields_t``,
                                        word 1 failing bits
0x300      ``LRC_STATUS``         RO    ``lrc_status_t`` (section 8.7)
0x304      ``LRC_RETRY_TIMEOUT``  RW    [15:0] cycles before a request is resent, reset 1,024
0x308      ``LRC_RETRY_LIMIT``    RW    [3:0] resends before the retry-limit report, reset 3
0x30C      ``LRC_COUNTS``         RO    [7:0] answers dropped, [15:8] resends, [23:16]
                                        analyses discarded, each saturating
0x310      ``LRC_UNREPAIRED0``    RO    SRAMs 31 to 0 left unrepaired, one bit each
0x314      ``LRC_UNREPAIRED1``    RO    SRAMs 63 to 32 left unrepaired
0x318      ``LRC_LAST``           RO    Last analysis: [5:0] SRAM, [7:6] verdict (0 none,
                                        1 no fail, 2 repair chosen, 3 unrepairable),
                                        [9:8] row spares chosen, [11:10] column spares chosen
0x31C      ``LRC_CHAIN``          RO    [15:0] chain loads completed, saturating; [31:16]
                                        ones seen on ``repair_data_i`` during the last load
0x320      ``LRC_CONFIG``         RW    [0] soft-repair enable, reset 0
0x380+4i   ``LRC_ENTRY[i]``       RO    Entry i of 32: [17:0] repair (``repair_t``), [20:18]
                                        state (``lrc_entry_state_e``)
=========  =====================  ====  ===================================================

8.3 Scan
--------

A ``SCAN_SETUP`` sets the chain length ``L`` (1 to 2,048, sent as ``L-1``)
and the pattern count ``N`` (1 to 65,535) of a run. A set-up that arrives
during a run ends that run and starts its own, and is answered by a ``COMPL``
with status ERROR and its own tag. A set-up with ``N`` zero starts no run and
is answered the same way. The run then takes
``(N+1) * L`` slices from the ``SCAN_DATA`` packets that follow, 1 to 8 a
packet, in order. Slices are grouped in windows of ``L``. In window ``k`` the
scan host shifts the stimulus bits of pattern ``k`` into the chains while the
response of pattern ``k-1`` comes out. Slice ``j`` of a window carries the
stimulus for cell ``L-1-j`` and the expected value and mask (one bit compares)
for the bit that comes out of cell ``L-1-j``. Window 0 compares nothing and
window ``N`` shifts in stimulus that is never captured. After each window
``k < N`` the scan host pulses capture once. After window ``k >= 1`` it sends
a ``SCAN_RESULT`` for pattern ``k-1`` with its failing-bit count (saturating
at 4,095) and, when the window ends at the last slice of a ``SCAN_DATA``
packet, with that packet's SCAN credit (section 7). It logs the pattern if
it failed and the log has room (first failing chain and cell). The tag of
every ``SCAN_RESULT`` is the tag of the run's ``SCAN_SETUP``.

Shifting stalls while the next slice has not arrived or the cluster holds
``ready`` low. A ``SCAN_DATA`` packet outside a run, or slices beyond the
run's end, are dropped and reported with one ``COMPL`` status ERROR for the
packet.

8.4 MBIST
---------

An ``MBIST_RUN`` selects one SRAM, its geometry (``2^row_bits`` rows, 1 to
1,024, and ``2^col_bits`` words a row, 1 to 8), the read latency ``L`` and
the algorithm: March C- with a solid background, checkerboard, or the
programmed elements. Addresses are visited in order of ``row * cols + col``,
upwards or downwards, one operation a cycle.

A March element is 16 bits, as follows. The first element with ``valid``
low ends the program.

=========  =============  ================================================
Bits       Field          Meaning
=========  =============  ================================================
[15]       ``valid``      Element present
[14]       ``down``       Address order, 0 up and 1 down
[13:12]    ``ops_m1``     Operations at each address, minus one
[11:4]     ``ops``        Operation ``k`` at [5+2k:4+2k]: 0 r0, 1 r1, 2 w0, 3 w1
[3:2]      ``bg``         Background: 0 solid, 1 checkerboard, 2 row stripe,
                          3 column stripe
[1:0]      zero
=========  =============  ================================================

Data 0 at bit ``b`` of word ``(row, col)`` is 0 for solid,
``row[0] ^ col[0] ^ b[0]`` for checkerboard, ``row[0]`` for row stripe and
``col[0] ^ b[0]`` for column stripe. Data 1 is its inverse. March C- is
``{up(w0), up(r0,w1), up(r1,w0), down(r0,w1), down(r1,w0), up(r0)}`` on a
solid background. Checkerboard is ``{up(w0), up(r0), up(w1), up(r1)}`` on a
checkerboard background.

Each read is compared with its expected word when its data arrives. A word
with any differing bit is a failing word. The run ends with a ``COMPL`` whose
status is OK, FAIL, ABORTED (power fell or the NI aborted) or ERROR. A run
is refused with ERROR when ``row_bits`` is over 10, the algorithm code is 3,
the programmed algorithm has no valid element, or ``row_bits`` and
``col_bits`` are both zero. Because ``pwr_ok_i`` reaches the MBIST
through a synchronizer, reads of a collapsing domain can be compared before
the fall is seen. The MBIST therefore holds its ``COMPL`` for 4 cycles after
the last compare and ends the run ABORTED if power fell or ``abort_o`` was
high at any time from its start to that point. The last cycle of the hold is
the one that ends at edge ``m + 7`` of the MBIST document's timing table, and
a fall or an abort seen in that cycle counts. ``pwr_ok_i`` reaches the MBIST
two edges after the pin (section 3). A fence written to ``CL_CTRL`` of an
ACTIVE cluster raises the NI's ``abort_o`` at the second edge after the edge
that ends the setup phase of the APB access that writes it. That is two
edges before the access completes, because an APB access to a scheduler
register completes at the fourth edge after its setup phase. A run that
does not end OK or FAIL passes no result to the BIRA.

A run tests the SRAMs only while their repair registers hold every repair of
the LRC, so it is gated by the LRC's ``repair_ready`` (section 8.7). A
command that is not refused waits in the MBIST's command buffer until a
cycle in which ``repair_ready`` is high, and the run starts in that cycle. A
command held in the buffer in a cycle with ``abort_o`` high or ``pwr_ok_i``
low starts in that cycle instead, issues no operation, leaves ``test_en`` low
and ends ABORTED. A run command sent during the boot distribution therefore
waits for the chain load that follows the boot.

The wait has a bound. A command that is still waiting in the cycle in which
the 64th heartbeat of its wait falls due (section 8.5), which is 32,768
cycles after its first waiting cycle, is not started. The MBIST sends that
heartbeat and then a ``COMPL`` with status BUSY and ``info`` zero, issues no
operation, passes nothing to the BIRA and shows BUSY in ``MBIST_STATUS``. A
command waits only in a cycle with ``repair_ready`` low, ``abort_o`` low and
``pwr_ok_i`` high. In the cycle of the 64th heartbeat a command that sees
``repair_ready`` high therefore starts its run, and one that sees ``abort_o``
high or ``pwr_ok_i`` low starts a run that ends ABORTED, as above. The
heartbeat of that cycle is then the run's, and no BUSY end follows.
The progress timer of the MBIST is kept alive by the heartbeats of the wait,
so the cluster is not fenced for it. The bound is well above the boot and
first chain load of the large build, so BUSY means that the LRC did not
become ready (for example a boot distribution that never ended, or a
request that waits longer than its retry settings allow). The host may send
the command again.

At the end of the 4-cycle hold the status is decided and the BIRA is told
that the run ended. Unless the run ended ABORTED, the ``COMPL`` is then held
until the first cycle from the next edge on in which ``repair_ready`` is
high, so a run whose analysis produced a repair ends only after the chain
load that the repair caused. A cycle with ``abort_o`` high or ``pwr_ok_i``
low ends this wait at once, and the ``COMPL`` keeps the status decided at
the hold. The MBIST is busy (``MBIST_STATUS[0]``) while a command waits and
until its ``COMPL`` is loaded.

While a run drives the SRAM test bus, the LRC starts no chain load (section
8.7). That is while the MBIST's ``run`` line is high, which for a run that
issues operations is from its start to edge ``m + 8`` of the MBIST
document's timing table (section 3.2), one edge after the end of the hold. A load
requested meanwhile waits for the end of the run. The wait of the
``COMPL`` for ``repair_ready`` begins in the last cycle of ``run``, the one
that ends at edge ``m + 8``, so the ``COMPL`` follows every load that is
pending or running in that cycle or is requested before ``repair_ready`` is
next high. A ``RELOAD`` taken by the LRC at edge ``c`` requests its load at
edge ``c + 1``, so one taken at ``m + 6`` or earlier holds the ``COMPL``. A
load requested at edge ``m + 8``, such as that of a ``RELOAD`` taken at
``m + 7``, still starts only after the run, but it holds the ``COMPL`` only
when ``repair_ready`` was low for another reason in the cycle that ends at
``m + 8``. Otherwise, as after a run without failing words, the ``COMPL`` is
offered from ``m + 9``, ahead of that load and of the ``RELOAD``'s own
``COMPL``.

8.5 Heartbeats and fencing at the tile
--------------------------------------

A unit that works on a long command sends a ``HEARTBEAT`` naming itself
every 512 cycles of progress. The MBIST counts every cycle in which a run
command waits for ``repair_ready`` (at most 32,768 cycles, section 8.4) and
every cycle from the start of a run to
the end of the wait for ``repair_ready`` after its hold, and the scan host
every shift of a run, so a scan host whose chains are held not ready sends
none. The count restarts at the start of each run that did not wait, and at
the first waiting cycle of a run that did. A heartbeat
that falls due while the unit's message port is busy is sent once the port
is free, and two that fall due before it is free are sent as one. While
``fence_i`` is high or ``pwr_ok_i`` is low, the NI sinks every inbound CTRL
and SCAN packet whole, returns its credits, answers each command with a
``COMPL`` of status FENCED (or ABORTED when only power is low) and holds
``abort_o`` high, which ends any scan or MBIST run. The ``COMPL`` of a fenced
command names the unit the command was meant for, so the controller can
release that unit. The scan host and the MBIST must keep accepting their
stream and commands while ``abort_o`` is high, so the fence collects every
credit. A packet whose body
flits are still in the mesh when the fence starts is taken to its tail,
even if the fence ends before the tail arrives. It is sunk, unless its head
was already offered to the scan host, in which case it is delivered whole,
because an offered head is never withdrawn. Packets queued in the NI whose
heads have not been offered are sunk. A command already offered to its unit
when the fence starts is handed to that unit, which answers it (an MBIST run
ends ABORTED). A later command, an ``LRC_CMD`` included, is answered FENCED
(or ABORTED) by the NI, with the status of the fence's last cycle when the
fence ended before the packet's tail. A malformed packet under the fence is
answered FENCED (or ABORTED) with unit REGS and is still counted in
``NI_UNKNOWN``. An MBIST run whose command is taken while
``abort_o`` is high ends ABORTED and passes no result to the BIRA. Every
heartbeat of a run is sent before the run's final answer, and none after
it. REQ and RSP traffic and the LRC are never fenced.

8.6 Redundancy analysis
-----------------------

The BIRA analyses the SRAM of each MBIST run with the spares that the LRC
reports still free for that SRAM. A fail is one failing cell, named by its row
and its physical column ``{bit, col}``. A spare row replaces one row of the
SRAM and a spare column one physical column in every row. The signals between
the MBIST, the BIRA and the LRC are listed below. All are synchronous to
``clk_i``.

==========================  ======  ======================  ==============================================
Signal                      From    Type                    Description
==========================  ======  ======================  ==============================================
``bira_start``              MBIST   logic                   One-cycle pulse when a run starts
``bira_sram``               MBIST   logic [5:0]             SRAM of the run
``bira_fail_valid``         MBIST   logic                   One failing word, at most one a cycle
``bira_fail``               MBIST   ``fail_word_t``         SRAM, row, column and failing bits
``bira_end``                MBIST   logic                   One-cycle pulse when the run ends
``bira_usable``             MBIST   logic                   With ``bira_end``: run ended OK or FAIL
``lookup_sram``             BIRA    logic [5:0]             SRAM of the current or last analysis, from
                                                            the cycle after ``bira_start``
``spare_used``              LRC     logic [3:0]             Spares of ``lookup_sram`` already taken:
                                                            [1:0] rows 1 and 0, [3:2] columns 1 and 0
``result_valid``            BIRA    logic                   Analysis result offered to the LRC
``result_ready``            LRC     logic                   LRC takes the result
``result``                  BIRA    ``bira_result_t``       Chosen spares by spare index, or unrepairable
``lrc_busy``                LRC     logic                   Boot not finished, soft entries being
                                                            entered, or requests of an earlier result
                                                            pending with the soft-repair enable clear
``discard``                 BIRA    logic                   One-cycle pulse for each analysis discarded
``busy``                    BIRA    logic                   An analysis is running, searching, held or
                                                            offered
``repair_ready``            LRC     logic                   Chain holds every repair and no repair is in
                                                            progress (section 8.7), gates MBIST runs
==========================  ======  ======================  ==============================================

The MBIST has no back-pressure, so the BIRA takes one failing word in every
cycle. The same cell fails in several March elements, so a fail that is
already listed or covered by a chosen spare is ignored. The free spares of an
analysis are those that ``spare_used`` does not mark in the cycle after
``bira_start`` and that the analysis has not yet taken. The analysis runs in
two phases:

* Must-repair, while the run goes on. Each failing word is checked when it
  arrives, and only fails that no chosen spare covers are counted. If the
  word's new fails and the listed fails of its row are more than the free
  spare columns, the row takes a free spare row. Otherwise each new fail
  whose physical column already holds as many listed fails as there are free
  spare rows takes a free spare column. The fails that a spare covers leave
  the fail list. Every other new fail enters the 8-entry fail list. A fail
  that finds the list full, and a must-repair line that finds no free spare
  of its kind, make the SRAM unrepairable.
* Search, after the run ends. The remaining fails of the list are covered by
  trying every order of row-or-column choices: at each listed fail not yet
  covered, the sequence takes a spare row or a spare column, within the free
  spares. With 2 spare rows and 2 spare columns there are at most 16
  sequences. The search is pipelined over the list with one stage a step, and
  the first sequence that covers every fail wins, in the order that the
  redundancy analyser document gives. If none does, the SRAM is
  unrepairable.

Spares are taken lowest free index first. A result with no spare chosen and
not unrepairable means that the run found no fail. A result marked
unrepairable chooses no spare.

The result is offered to the LRC only after the run ended with
``bira_usable`` high, the search is complete, and 3 further cycles have
passed, and only if the synchronized ``pwr_ok_i`` was high in every cycle
from ``bira_start`` to the offer and the cluster was never fenced in that
time. Otherwise the analysis is discarded and counted in ``LRC_COUNTS``. A
fence, a fall of power and a new ``bira_start`` clear an analysis that has
not been taken. While ``lrc_busy`` is high a new result waits, and a new run
that starts meanwhile discards it. The LRC shows in ``spare_used`` every spare
taken for an earlier result from the first cycle in which ``lrc_busy`` is
low. A result that chooses a spare marked in ``spare_used`` when it would be
offered is discarded, so a spare is never requested twice. Every entry that
is not free marks its spare in ``spare_used``, so a spare held by a soft entry
is taken whether or not a record backs it.

Once offered, ``result_valid`` stays high and ``result`` stable until
``result_ready``. ``result_valid`` is low in every cycle in which the cluster
is fenced, ``pwr_ok_i`` is low or ``bira_start`` is high, so a result is never
taken in such a cycle, and such a cycle withdraws an offered result and
discards its analysis. Each discarded analysis pulses ``discard`` once.

8.7 Local repair cache
----------------------

The LRC holds 32 entries. Each holds a repair (``repair_t``) and one of the
states listed below, which ``LRC_ENTRY`` shows. A new repair takes the lowest
free entry, and a freed entry reads as zero. An entry is applied when the
repair chain loads its repair into the SRAM wrappers. The LRC is never
fenced. It works while its cluster is off, except that it does not shift the
repair chain, and it keeps its entries across a power cycle of the cluster.

===================  ====  =======  =====================================================
State                Code  Applied  Meaning
===================  ====  =======  =====================================================
free                 0     no       Unused
reserved             1     no       Set aside for the outstanding request of a result
                                    taken with the soft-repair enable clear
granted              2     yes      Backed by a record granted since the last reset
fuse                 3     yes      Loaded from a ``BOOT_RECORD``
soft queued          4     yes      Soft entry whose request is not yet sent
soft requested       5     yes      Soft entry whose request is outstanding
soft refused         6     yes      Soft entry refused by the allocator, no record backs
                                    it
===================  ====  =======  =====================================================

Code 7 is not used. Every state other than free marks its spare in
``spare_used``. A soft entry is never written to the fuse store, so a soft
repair that no record backs is lost at reset and found again by the next
boot's test. Because the allocator's ceiling is 28 records per cluster
(Mailbox Protocol, section 4.2), at least 4 entries always remain for soft
entries that no record backs.

Boot. After reset the LRC loads each ``BOOT_RECORD`` into a free entry as
fuse-loaded. Its boot is finished when it has received ``BOOT_END`` and
exactly the number of ``BOOT_RECORD`` that the marker carries, in any order
(Mailbox Protocol, section 5). A ``BOOT_END`` whose count is below the
number of records already received finishes the boot at once, keeps those
records, sets the boot-mismatch bit of ``LRC_STATUS`` and sends
``LRC_REPORT`` event BOOT_COUNT. Any ``BOOT_RECORD`` or ``BOOT_END`` after
the boot is finished, a second ``BOOT_END``, and a ``BOOT_RECORD`` that finds
no free entry (which still counts towards the boot) set the protocol-error
bit and are dropped. The LRC then loads the repair chain.

Results. The LRC takes an analysis result from the BIRA only after its boot
is finished, while no soft entry is being entered, no spare of a result
taken with the enable clear is pending or outstanding, and its report queue
has room for two reports (see Reports below), and not in a cycle in which it accepts an answer or its retry timer
expires. It samples the soft-repair enable (``LRC_CONFIG[0]``) when it takes
the result, so a write to the enable applies to later results only.
``LRC_LAST`` gives the chosen spares as masks, bit ``k`` for spare ``k``. A
result marked unrepairable enters nothing, sends no request, marks the SRAM
in ``LRC_UNREPAIRED`` and sends event UNREPAIRABLE. A result without fail
changes nothing else.

Requests with the enable clear. For each chosen spare, in the order row
spare 0, row spare 1, column spare 0, column spare 1, the LRC reserves a free
entry and sends one ``SPARE_REQ`` (Mailbox Protocol, section 3), and it takes
the next result only when the last of them is answered. A grant turns the
reserved entry granted and reloads the chain. A refusal frees it, marks the
SRAM in ``LRC_UNREPAIRED`` and sends event REFUSED with the reason. A chosen
spare that finds no free entry sends no request, marks the SRAM, sets
``no_entry`` and sends event NO_ENTRY.

Soft repair with the enable set. A result taken at edge ``t`` that chooses
``k`` spares needs ``k`` free entries. With fewer free entries, nothing is
entered or requested, the SRAM is marked in ``LRC_UNREPAIRED``, ``no_entry``
is set and one event NO_ENTRY is sent. Otherwise the chosen spares are
entered at edges ``t + 1`` to ``t + k``, one an edge in the order row spare
0, row spare 1, column spare 0, column spare 1, each into the lowest free
entry in state soft queued. Edge ``t + k`` also requests a chain load, which
runs as a load after a grant does (table below, with ``g = t + k``). The
LRC then sends one ``SPARE_REQ`` for each soft queued entry without waiting
for anything but the mailbox. In each cycle with no request outstanding, the
request register empty and no spare of a result taken with the enable clear
pending, the lowest soft queued entry is requested and becomes soft
requested. Its ``SPARE_REQ`` is offered from the second edge after the edge
that wrote the entry at the earliest, and from ``a + 1`` after the edge ``a``
that accepted the previous answer. A grant turns a soft requested entry
granted, loads no chain and sends no report. A refusal turns it soft
refused, which it stays until reset, and sends event SOFT_REFUSED with the
reason. The SRAM stays repaired, so it is not marked in ``LRC_UNREPAIRED``.

The retry timer, the retry limit and the acceptance of answers follow the
Mailbox Protocol, section 3, for both kinds of request. At the retry limit
the LRC sends event RETRY_LIMIT with the sequence number, and the request
stays outstanding (an entry in state soft requested stays applied). Resends
by the timer and by RESTART are counted in ``LRC_COUNTS``.

Repair chain. A load shifts ``Srams`` words of 40 bits, the word of the last
SRAM first and most significant bit first, one bit a cycle, then pulses
``update`` for one cycle. The word of SRAM ``s`` has ``rowk_en`` and ``rowk``
from the applied entry with that SRAM, kind row and spare ``k``, and likewise
for the columns (address bits [7:0]). Entries in state free or reserved give
nothing, and of two applied entries for one spare the lower one is used. A
load starts after the boot, after each accepted grant of a reserved entry,
after the last soft entry of a result is entered, on each rise of the
synchronized ``pwr_ok_i``, and on an ``LRC_CMD`` RELOAD. Power that is good
in the first cycle after reset counts as a rise, so a load also runs before
the boot is finished. A request for a load that arrives during a load starts
another load after it. No load shifts from the second edge after ``pwr_ok_i`` falls (section 3).

No load starts while an MBIST run drives the SRAM test bus (section 8.4), in
either soft-repair mode. A load requested meanwhile, by a grant, a soft
result, a rise of ``pwr_ok_i`` or a RELOAD, stays pending and starts in the
first cycle after ``test_en`` has fallen on the bus, which is the start cycle
of the tables of the LRC document. The pending load keeps ``chain_loaded``
and ``repair_ready`` low, so the run's ``COMPL`` follows the load and no new
MBIST command starts a run before it. A load requested at the run's last
edge is the exception given in section 8.4. A RELOAD is therefore held, never
refused, and its ``COMPL`` follows its load. A fall of
``pwr_ok_i`` in mid-shift ends the shift at once without ``update`` and
leaves a load pending, which runs when power returns. ``LRC_CHAIN`` counts
the loads and the ones that came back on ``repair_data_i`` during the last
completed load, which are the previous contents of the chain.
``chain_loaded`` is high while the last load completed, no load is pending or
running, and ``pwr_ok_i`` is high. It goes to the scheduler
(``CL_STATUS[12]``) for the release of a fence.

Repair ready. ``repair_ready`` tells the MBIST that a run may start or end
(section 8.4). It is high in a cycle in which all of the following hold, and
it is not registered after them:

* The boot is finished and ``chain_loaded`` is high.
* No soft entry of a result is still to be entered.
* No spare of a result taken with the enable clear is pending, and no
  request for a reserved entry is outstanding, unless the outstanding
  request has reached the retry limit.
* The BIRA's ``busy`` is low, unless the outstanding request has reached the
  retry limit (its result could then wait without end).

A request has reached the retry limit from the edge that raises its
RETRY_LIMIT report until an answer is accepted or a RESTART resends it. An
expiry at the limit that finds no room in the report queue (see Reports
below) raises no report until a host reads the cluster's report and frees
an entry, and an answer accepted first ends it without a report. Until one
of the two, ``repair_ready`` stays low and the ``COMPL`` of a run waits. Soft
requested entries do not hold ``repair_ready`` low, because their grant
changes no chain word.

The outcome where requests meet is listed below.

===============================================  ===========================================================
Case                                             Outcome
===============================================  ===========================================================
Grant for an entry in state soft requested       Entry granted. No chain load, no report
Refusal of an entry in state soft requested      Entry soft refused until reset, event SOFT_REFUSED, SRAM
                                                 not marked unrepaired, no chain load
Result taken while a load runs                   Entries are written while it runs. The last entry's load
                                                 request leaves a load pending, which starts after the
                                                 running one completes and carries every entry.
                                                 ``repair_ready`` stays low until that load completes
Result taken while a soft request is             Taken. With the enable set its entries are written and
outstanding                                      loaded at once and queued for requests. With it clear its
                                                 spares wait for the answer and are requested before any
                                                 soft queued entry
MBIST run command while a load is pending or     The command waits in the MBIST until ``repair_ready`` is
running, or before the boot is finished          high (section 8.4)
``pwr_ok_i`` falls during the load after a soft  The load ends without ``update`` and stays pending. The
entry                                            entries stay, requests go on, and the load runs on the
                                                 next rise. A ``COMPL`` waiting for ``repair_ready`` is
                                                 released with its status
``RELOAD`` while a soft load is pending          One pending load serves both. ``RELOAD`` answers after the
                                                 first load that starts after the command
``RELOAD`` while an MBIST run drives the bus     Held. The load starts after the run lets the bus go, the
                                                 ``COMPL`` OK follows its ``update``, and the run's
                                                 ``COMPL`` follows the same load when the ``RELOAD`` was
                                                 taken at edge ``m + 6`` or earlier (section 8.4)
``RELOAD`` taken at edge ``m + 7`` or later of   The load starts after the run. The run's ``COMPL`` is
a run without failing words                      offered from ``m + 9``, ahead of the load and of the
                                                 ``RELOAD``'s ``COMPL``
Grant of a reserved entry during a run (a        The entry is granted at once. Its load waits for the end
request resent by RESTART after its retry        of the run and then runs as for a grant with the loader
limit opened the gate)                           idle. The run's result is that of the unchanged chain
Soft entries written during a run                Entered and requested at once. Their load waits for the
                                                 end of the run
``pwr_ok_i`` rises while a run holds the bus     The load of the rise waits for the end of the run
New MBIST run command while a load waits for     Waits in the MBIST until that load has completed
the end of a run
Enable written while a result is in progress     The result keeps the enable sampled when it was taken
Answer accepted in a cycle of an entry write     Both take effect. The answered entry is never the one
                                                 being written
===============================================  ===========================================================

Commands. ``LRC_CMD`` carries an operation in ``lrc_cmd_fields_t``. Each is
answered by one ``COMPL`` with unit LRC, as listed below.

===========  ==============================================================
Operation    Effect and answer
===========  ==============================================================
RESTART (1)  Clears the retry count and resends the outstanding request at
             once, OK. A copy that still waits for the NI is the resend.
             ERROR if no request is outstanding, also when its answer is
             accepted in the cycle of the command.
RELOAD (2)   Loads the repair chain. OK when the first load that starts
             after the command has pulsed ``update``, ABORTED when power is
             low at the command or falls before that (the load stays
             pending).
CLEAR (3)    Clears the sticky bits of ``LRC_STATUS``, ``no_entry`` and
             ``LRC_UNREPAIRED``, OK. Entries are not changed.
other        ERROR
===========  ==============================================================

``LRC_REPORT`` is a one-flit message to the controller with tag zero, sent
without a command. Its fields (``lrc_report_fields_t``) give the event, the
sequence number of the request concerned, the SRAM and, for REFUSED and
SOFT_REFUSED, the refusal reason. The events are listed below.

==============  ====  ========================================  ====================  ======  ========
Event           Code  Cause                                     ``seq``               SRAM    Reason
==============  ====  ========================================  ====================  ======  ========
RETRY_LIMIT     0     Expiry at the retry limit                 Outstanding number    Yes     0
REFUSED         1     Refusal of a reserved entry               Refused number        Yes     Yes
UNREPAIRABLE    2     Result marked unrepairable                Next number           Yes     0
NO_ENTRY        3     Spare or soft result without free entry   Next number           Yes     0
BOOT_COUNT      4     ``BOOT_END`` below the records received   Next number           0       0
SOFT_REFUSED    5     Refusal of a soft requested entry         Refused number        Yes     Yes
==============  ====  ========================================  ====================  ======  ========

Reports leave the LRC in the order in which they arose, through a queue of
three entries, and each leaves only while the LRC holds the report credit
of section 7. The credit line ``report_credit`` comes from the scheduler,
beside the fence line, and is high for one cycle for each report that a host
removed from the completion queue. A ``COMPL`` of an ``LRC_CMD`` is not held
behind a report that waits for the credit. While a request is outstanding,
one queue entry is kept for the report that its answer can cause, so an
accepted answer always finds room and the RSP stream is never held. Every
other report source waits for room beyond the kept entry: an expiry at the
retry limit and a spare that finds no free entry wait, and a request is not
sent. A result is taken only while two entries are free beyond the kept
one, one for its own report and one for a soft request sent in the same
cycle. A cluster whose reports are not read therefore holds back its own
results and requests, and nothing of other clusters.

The fields of ``LRC_STATUS`` (``lrc_status_t``) are: [0] boot finished, [1]
``chain_loaded``, [2] request outstanding, [3] busy (a result being analysed,
held, entered or requested), [4] retry limit reached (sticky), [5] protocol
error (sticky), [6] boot count mismatch (sticky), [7] chain load pending or
running, [15:8] sequence number of the next or outstanding request, [21:16]
entries not free, [22] ``no_entry`` (sticky), [23] ``repair_ready``, [24]
a chain load pending while an MBIST run holds the test bus, [25] a report
waits for the report credit. Sticky bits are cleared by ``LRC_CMD`` CLEAR, and an event in the cycle of the CLEAR
leaves its bit set. The retry registers can be written at any time and take
effect at the next timer start. ``LRC_CONFIG[0]`` is the soft-repair enable,
clear after reset, and can be written at any time.

9. Hub access
=============

9.1 Register file and lock
--------------------------

Both hosts reach one register file in the ``clk_i`` domain. Reads are always
allowed. Writes to any register other than ``LOCK`` are refused unless the
writing host owns the lock. A refused write changes nothing and returns
PSLVERR on APB or status DENIED on JTAG. An unmapped address, and a write
that a unit refuses for any other reason, returns PSLVERR or status ERROR.

A host claims the lock by writing ``LOCK`` with op CLAIM. The claim is
granted only when the lock is free. The owner frees it with op RELEASE. APB
may take the lock from JTAG with op BREAK and key ``0xB4EA``. JTAG can never
break an APB lock. When both hosts write ``LOCK`` in the same cycle, the APB
access is executed first. Any other pair of same-cycle accesses is also
executed APB first, then JTAG, so the outcome is that of this order. A lock
write that is not granted returns PSLVERR or DENIED.

Multi-word operations (an injected packet) are staged per host. The staging
of each host is separate, and the final commit write is checked against the
lock owner like any other write. When the lock leaves a host (release or
break), that host's staging is cleared, so a broken lock never leaves half a
packet behind.

9.2 Hub register map
--------------------

Hub registers are 32-bit words at 12-bit byte addresses. The following table
lists them. Writes need all four byte strobes on APB.

==========  ======================  ====  ==========================================================
Address     Name                    Type  Contents
==========  ======================  ====  ==========================================================
0x000       ``ID``                  RO    0x48500100
0x004       ``BUILD``               RO    [3:0] mesh x, [7:4] mesh y, [15:8] SRAMs, [23:16] records
0x008       ``LOCK``                RW    Read: [1:0] owner (0 none, 1 JTAG, 2 APB).
                                          Write: [1:0] op (1 claim, 2 release, 3 break), [31:16] key
0x00C       ``SCRATCH``             RW    Scratch, reset 0
0x010       ``IRQ_STATUS``          W1C   Interrupt status, bits below
0x014       ``IRQ_ENABLE``          RW    [7:0] interrupt enable, reset 0
0x100       ``SCHED_STATUS``        RO    [5:0] completion entries reserved, [15:8] messages
                                          queued without a reservation, [23:16] messages
                                          dropped for want of room (section 7)
0x104       ``PROGRESS_TIMEOUT``    RW    [15:0] progress timeout in cycles, default 1,024
0x108       ``POWER_BUDGET``        RW    [11:0] shift-power budget (section 10.6)
0x10C       ``HOST_WEIGHT``         RW    [3:0] host class weight (section 10.6)
0x110       ``JOB_TIMEOUT``         RW    Job timeout (section 10.6)
0x114       ``JOB_STATUS``          RO    Admitted cost and job counts (section 10.6)
0x118       ``FENCE_STATUS``        RO    Fenced and draining clusters (section 10.6)
0x11C       ``SLOT_CTRL``           RW    [3:0] SCAN slot length (section 10.6)
0x120       ``SLOT_STATUS``         RO    Slipped launches and slot length (section 10.6)
0x124       ``SLOT_IDLE``           RO    Held slots placed (section 10.6)
0x200+4i    ``INJ_DATA[i]``         RW    Staged packet, 18 words: flit ``i/2`` payload, low word first
0x280       ``INJ_COMMIT``          WO    [3:0] length, [6:5] VNET (CTRL or SCAN)
0x284       ``INJ_STATUS``          RO    [0] pending, [1] error, [15:8] packets injected (own host)
0x300       ``CQ_STATUS``           RO    [5:0] entries in the completion queue, answers and
                                          reports (at most 32 plus one per cluster)
0x304       ``CQ_FIELDS``           RO    Oldest entry: head fields
0x308       ``CQ_INFO``             RO    Oldest entry: [4:0] type, [15:8] tag, [27:24] cluster
0x30C       ``CQ_DATA``             RO    Oldest entry: tail bits [31:0] of a two-flit message
0x310       ``CQ_POP``              WO    Any write removes the oldest entry
0x400+4c    ``CL_STATUS[c]``        RO    [0] pwr_ok, [1] fenced, [4:2] CTRL credits,
                                          [7:5] SCAN credits, [11:8] units with a command outstanding,
                                          [12] repair chain loaded (section 8.7)
0x480+4c    ``CL_WEIGHT[c]``        RW    Weight of cluster ``c`` (section 10.6)
0x4C0+4c    ``CL_CTRL[c]``          RW    Fence state, causes and release (section 10.6)
0x600       ``PDMA_...``            --    Pattern DMA registers (section 14.7)
0x800       ``ALLOC_STATUS``        RO    ``alloc_status_t`` (section 13.3)
0x804       ``ALLOC_CTRL``          WO    [0] commit the settings, [1] clear the sticky status bits
0x808       ``ALLOC_COUNTS``        RO    [7:0] free records, [15:8] lost records, [23:16] stale
                                          requests dropped (saturating), [31:24] records waiting
                                          for programming
0x80C       ``ALLOC_FUSE``          RO    [7:0] records programmed, [15:8] verify failures,
                                          [23:16] records retried, all saturating
0x810       ``ALLOC_FUSE_CTRL``     RW    [0] program on grant, [6:4] retry limit (section 13.4)
0x814       ``ALLOC_FUSE_COMMIT``   WO    [0] start a fuse commit (section 13.4)
0x818       ``ALLOC_FUSE_TIMING``   RW    [5:0] read strobe, [13:8] program pulse, [19:16]
                                          recovery, in cycles (section 13.4)
0x81C       ``ALLOC_FUSE_RESULT``   RO    Last fuse commit: [7:0] records programmed, [15:8]
                                          retried, [23:16] relocated (section 13.4)
0x840+4c    ``ALLOC_SETTING[c]``    RW    Staged setting: [4:0] quota, [12:8] shared-pool cap
0x880+4c    ``ALLOC_ACTIVE[c]``     RO    Active setting: [4:0] quota, [12:8] cap, [20:16] owned
0x900+4r    ``ALLOC_SHADOW[r]``     RO    Record r of the shadow, as ``fuse_record_t``
0xB00+4k    ``ALLOC_STATE[k]``      RO    Records 16k to 16k+15, two bits each
                                          (``record_state_e``), record 16k+i at [2i+1:2i]
==========  ======================  ====  ==========================================================

The scheduler's registers for jobs, weights and fencing are listed in
section 10.6 and the pattern DMA's in section 14.7. Addresses of the
scheduler's window (0x100 to 0x4FF), the DMA's window (0x600 to 0x7FF) and
the allocator's window (0x800 to 0xBFF) that these tables do not list,
per-cluster entries past the last cluster, and ``ALLOC_SHADOW`` and
``ALLOC_STATE`` entries past the last record are unmapped. Addresses 0x500
to 0x5FF and 0xC00 to 0xFFF are unmapped.

The interrupt status bits are: 0 completion queue not empty (level, not
cleared by writing), 1 fence, 2 lock broken, 3 injection error, 4 job done,
5 job error, 6 allocator error, 7 fuse programming done. ``irq_o`` is high
while any enabled status bit is set.

9.3 JTAG TAP
------------

The TAP follows IEEE 1149.1 with a 4-bit instruction register. It is an
internal test port with no boundary-scan register. The instructions are
listed below. Every other code selects BYPASS.

=========  ==========  ======  ====================================================
Code       Name        DR      Description
=========  ==========  ======  ====================================================
0b0001     IDCODE      32      Device identification 0x14850001, loaded at reset
0b1000     FABRIC      44      One register access of the hub
0b1111     BYPASS      1       Bypass
=========  ==========  ======  ====================================================

Capture-IR loads 0b0001. In FABRIC the data register shifted in is
``{start[43], write[42], word_address[41:32], wdata[31:0]}``. Update-DR with
``start`` high launches the access if none is in flight, and is otherwise
ignored with sticky status BUSY. Capture-DR loads
``{9'b0, status[34:32], rdata[31:0]}``, where status is one of OK (0), BUSY
(1, in flight), DENIED (2), ERROR (3) or ABORTED (4), for the last access.

The access crosses to ``clk_i`` by a four-phase handshake with two-flop
synchronizers, and the request fields stay stable while the request is high.
The fields are taken one TCK edge before Update-DR, so a ``trst_ni`` that
meets the Update-DR edge launches the access with the fields shifted in or
launches nothing.
After a fabric reset the clock side treats a request that is already high as
stale, answers it ABORTED without executing it and waits for the request to
fall. The request register and request level are cleared by the handshake or
by a fabric reset, never by ``trst_ni``. An access whose request is cleared
by a fabric reset reads back ABORTED. The TAP takes the abort from the fabric
reset level through a two-flop synchronizer, so the status may read BUSY
until the fourth rising TCK edge after ``rst_ni`` falls, and a Capture-DR on
the fifth or any later edge loads ABORTED. A launch is refused with ABORTED
until the TAP has seen the fabric reset end, which takes four rising TCK
edges after ``rst_ni`` rises (five when it rises close to an edge, and five
in test mode). In test mode the TCK side keeps every fabric reset, including
a pulse that contains no rising TCK edge, until the TAP has seen it. A launch
in that time raises no request and reads back ABORTED. After a TAP reset the
TAP side drops the request once the answer is seen, discards that answer and
reports BUSY to any new access until the answer level is low again.

9.4 APB
-------

The APB slave takes one transfer at a time and inserts wait states until the
register access is done. PSLVERR is set with PREADY for an unmapped address,
a refused write or a write without all byte strobes. While the fabric is in
reset PREADY stays low.

10. Scheduler
=============

10.1 Host injection
-------------------

A host stages a packet in its own ``INJ_DATA`` words (the head payload fully
formed, including ``dst``, ``src = (0,0,EP_CTRL)``, ``mtype``, ``len`` and
``tag``) and writes ``INJ_COMMIT``. A commit by a host that does not own the
lock is a refused write (section 9.1). It changes nothing, so it sets no
error bit and raises no interrupt. An owner's commit is refused (status
error, interrupt bit 3) if a packet is already pending for this host, the
length is 0 or over 9, a CTRL packet is longer than 2 flits, or ``dst`` is
not a cluster of the build. A pending packet is
injected once its target's end-to-end credit, completion reservation and
unit rule (section 7) allow it. Host packets form their own class with no
job and no power cost. A host SCAN packet for a cluster with an admitted
job waits until the job has ended. A host packet for a draining cluster
waits until the cluster is fenced or active again. A fenced cluster still
takes host packets, and its NI answers each command with ``COMPL`` status
FENCED (section 8.5).

The completion queue holds 32 answers for the hosts. Every answer from a
cluster except ``CREDIT`` and ``HEARTBEAT``, and except the answers charged
to a job's packets (section 10.3), enters it. The scheduler consumes every
inbound CTRL message. It takes one flit a cycle, except in the cycle after it
takes a ``SCAN_RESULT`` that carries a credit.

10.2 Jobs and admission
-----------------------

A test job is one scan run of one cluster, described by a descriptor that
the pattern DMA fetches from the cluster's ring (section 14). Each cluster
has at most one job in the scheduler at a time. A job passes through the
states listed below.

============  ==================================================================
State         Meaning
============  ==================================================================
Ready         Fetched and well formed, waiting for admission
Admitted      Its cost is counted against the budget and its packets may be sent
Ending        No further packet will be sent, waiting for credits and answers
============  ==================================================================

Ready jobs are admitted oldest first, in the order in which they became
ready, at most one a cycle. The oldest ready job is admitted when the sum of
admitted costs plus its own cost is at most ``POWER_BUDGET``. Otherwise it
waits, and no younger job is admitted before it. A lower budget never ends
an admitted job. The oldest ready job then waits until enough cost is
released.

A ready job whose own cost is above ``POWER_BUDGET`` can never be admitted.
It is ended at once with status ERROR (cause over budget) and interrupt
bit 5. The check is made when the job becomes ready and, for every ready job,
in the cycle after each write of ``POWER_BUDGET``. A ready job of a cluster
that is draining or fenced is ended at once with status FENCED and blocks
nothing.

When several jobs end in one cycle, their end events are queued in order of
cluster index. A ready job of a cluster that is not ACTIVE ends FENCED even
when its cost is also above the budget. An end event carries the status and
cause, with type ``MSG_NONE``, tag 0 and fields 0. An answer event carries
status OK and cause NONE.

An admitted job's first packet is its ``SCAN_SETUP``, followed by its
``SCAN_DATA`` packets in order (section 14.3). The ``SCAN_SETUP`` waits
while a host SCAN packet of the cluster is not yet credited. A ``COMPL`` with
status ERROR charged to a job's ``SCAN_SETUP`` means that the set-up ended a
run that was in progress. It does not change the job's status. Its job timer starts at
admission. The job enters Ending when its last packet has been sent, or when
the DMA stops it after an error. It ends when every packet sent for it is
credited and every answer to them has arrived, and its cost is released in
that cycle. A job of a cluster that becomes fenced ends when the cluster
reaches FENCED, with status FENCED.

10.3 Job answers
----------------

Answers charged to a job's packets (``SCAN_RESULT`` and ``COMPL`` of unit
SCAN) do not enter the completion queue. They enter the job event queue, in
arrival order, and the DMA takes them from there (section 14.5). When a job
ends, the scheduler places an end event with the job's status behind the
job's last answer. The job event queue holds 16 answer entries and one end
event for each cluster of the build (68 entries in the small build, 272 in
the large). The queue is one queue in arrival order, and a cluster's answer
entries are a count that no other cluster's packets reserve. 16 entries
hold two packets of the largest count (section 14.3), or four of a count of
4 or less.

Answer entries are reserved as for the completion queue (section 7), each
packet in its own cluster's entries. A ``SCAN_SETUP`` of a job reserves 1
entry and a ``SCAN_DATA`` packet of a job reserves the count that the DMA
gives with the packet (section 14.3). That count is 0 or 1 when ``L`` is at
least 8 and the bound ``1 + floor(7 / L)`` otherwise. A cluster's answer
entries that hold none of its queued answers and none of its packets'
reservations are its free entries. Each entry of a cluster's window of uncredited SCAN packets
records whether it is a job's or a host's packet.

Each cluster has an answer allowance, counted in quarter entries, which
ties the entries that it may reserve to the slots placed for it. A job
packet of count ``k`` is within its allowance when the allowance plus ``S``
is at least ``4k``, ``S`` being ``SLOT_CTRL[3:0]`` in the cycle of the
choice or of the held slot (section 10.4), so the slot counts towards its
own packet. A packet of count 0 is always within its allowance. A job
packet chosen for the cluster leaves the lesser of 128 and the allowance
plus ``S`` less ``4k``. A held slot placed while the cluster's packet is
not within its allowance leaves the allowance plus ``S``, and one placed
for a packet within it, held for a credit, a host packet or answer room,
leaves the allowance as it was. The allowance is cleared in every cycle in
which the cluster is not ACTIVE or its job is not Admitted, so a job starts
with none.

A job packet that is ready, whose cluster holds a SCAN credit and has no
host SCAN packet uncredited, and that is within its allowance is sent when
its cluster's free entries cover its count. Otherwise it is held, and a
packet within its allowance that its cluster's free entries do not cover is
short of answer room. The free entries that a choice sees already exclude
the packets chosen in earlier cycles. Entries given back at a credit become
free one cycle later than the credit takes effect. A packet short of answer
room is held until its cluster's free entries cover its count, and the
packets that it misses meanwhile are not made up.

The allowance lends a cluster a quarter entry for each cycle of the slots
placed for it, so the entries that its packets reserve average at most a
quarter entry for each such cycle. A cluster runs short of answer room only
through its own packets, when its answers or credits are slow. Its held
turns keep its number of slots in a round (section 10.4), so the slots of
the other clusters, and the packets that they send in them, do not change.
Which slots are held for room, like those held for a credit, is free. The
slots held by the
allowance follow from the rules above.

While the allowance alone holds a cluster whose packets have count ``k``,
its packets and held slots repeat every ``4k`` of its slots, of which ``S``
carry a packet. A job whose data packets have count 8 (``L`` of 1)
sends ``S / 32`` of a packet a slot, 13/32 at ``S = 13``, and one of count
4 (``L`` of 2) ``S / 16``. A count of 3 is held by the allowance only while
``S`` is below 12, and counts of 2 or less never are.

An answer of unit SCAN is charged to the oldest uncredited SCAN packet of its
cluster that still has an entry reserved, which need not be the packet that
caused it, and it is queued in the queue of that packet. A reservation left
over at the packet's credit is released. An answer that finds no uncredited
packet of its cluster with an entry reserved has no reservation. It is
counted in ``SCHED_STATUS[15:8]`` and goes to the completion queue, where it
is queued only while more than 9 answer entries are free and is otherwise
dropped and counted in ``SCHED_STATUS[23:16]`` (section 7). It never enters
the job event queue, so the DMA neither counts it as a result nor records an
error for it. For a job this can happen only to the ``COMPL`` of a packet
that reaches the scan host after an abort has ended its run (section 14.3).

10.4 Weighted sharing
---------------------

Packets are chosen by deficit round robin over 17 classes: the clusters of
the build and the host class. Each class has a weight of 1 to 15
(``CL_WEIGHT`` and ``HOST_WEIGHT``) and a quantum of 9 flits for each unit
of weight. Packets are served whole, and their length in flits is charged
to the deficit of their class.

* A cluster class is eligible when its cluster is active, it has an
  admitted job whose next packet is ready in the DMA, it holds a SCAN credit,
  and the packet is within the cluster's answer allowance and has answer
  room by the rules of section 10.3.
* The host class is eligible when a pending host packet meets its target's
  end-to-end credit, completion reservation and unit rule (section 7).

A class is held when it has a packet ready that it cannot send for want of a
credit, of answer allowance or of answer room. A cluster class is held when
its cluster is active and its admitted job's next packet is ready in the
DMA, but the cluster has no SCAN credit, the packet is not within its
answer allowance or the packet is short of answer room (section
10.3), or a host SCAN packet of the cluster is not yet credited. The host
class is held when no host packet is eligible and a pending host SCAN packet
lacks only its target's SCAN credit or its completion reservation. A host
CTRL packet is never held, because it takes no slot. A class with no packet
ready, such as a job whose next packet has not landed in the DMA, is
neither eligible nor held.

The host class's eligibility and the packet it offers are those of the
cycle before, so a committed packet can be chosen from the second cycle
after its commit, and in the cycle after a host packet is chosen the
host class waits. A host packet is never chosen for a cluster that is
draining in the cycle of the choice, nor a host SCAN packet for a cluster
whose job is admitted or ending in that cycle.

The round robin visits the classes in index order, the host class last, and
stops at every class that is eligible, held, draining or fenced. When it
arrives at a class, the class's quantum is added to its deficit. While the
class is eligible and its deficit is at least the length of its next packet,
that packet is chosen and the length subtracted. While the class is held and
its deficit is at least 9 flits, it keeps its turn. One idle slot (a held
slot) is placed for it and 9 flits are subtracted when the queue of chosen
SCAN packets is empty, no packet head waits for its slot, and the next slot
starts within 4 cycles for a cluster class or 2 cycles for the host class. A
job packet chosen 4 or more cycles before a slot starts, or a host packet 2
or more cycles before, takes that slot, and one chosen later does not. A
packet that becomes eligible by then is therefore chosen as above and takes
the slot, and every held slot takes the next slot to start. The round
robin then moves to the next class. A class that is not backlogged has its
deficit set to zero when it is passed. A cluster class is backlogged while
its admitted job has a packet ready or being fetched (``pkt_valid`` or
``pkt_info.last`` not yet taken), and the host class while a host packet is
pending. A backlogged class that is passed or left keeps its deficit, of
which at most 8 flits are kept when a new quantum is added.

The controller launches SCAN packets on a grid of slots of ``S`` cycles,
``S`` being ``SLOT_CTRL[3:0]``. A slot carries at most one SCAN packet of a
job or a host, whatever its length, and every SCAN packet takes one slot.
A launch is the cycle in which the scheduler hands the packet's head to
the controller NI, and it is made in the first cycle of a slot. The first
cycle after reset starts a slot, and each slot starts ``S`` cycles after
the one before it, whether it carries a packet or not, so a packet chosen
while a slot is under way waits for the next slot start. Host CTRL packets take no slot. They are charged to the host class's
deficit and handed to the NI beside the SCAN packets, and the controller NI
sends a CTRL flit only in a cycle in which no SCAN flit can go, so they
never delay a launch. A slot takes the value of ``SLOT_CTRL`` that holds in its first
cycle, so a value written while traffic runs takes effect at the next slot
start and the slot in progress keeps its length.

A launch slips when its packet is due in the first cycle of a slot but its
head cannot be handed in that cycle, because the controller NI's SCAN
packet buffer in turn still holds a packet. A packet whose head is not
ready at the scheduler's output when its slot starts leaves the slot empty
and takes a later one, which is not a slip. The slot then starts in the
cycle in which the head is handed, and every later slot moves with it. Each
slipped launch is counted in ``SLOT_STATUS``.

A cluster that is draining or fenced keeps its share of the link as idle
slots. When the round robin arrives at it, the scheduler places a run of as
many idle slots as the cluster's weight in the order of chosen SCAN
packets, sets the cluster's deficit to zero and moves on. Nothing is
launched in an idle slot, and packets still in the NI or the mesh neither
shorten nor lengthen it. A backlogged cluster of weight ``w`` fills ``w``
slots in each round with 9-flit packets or held slots, so after a fence
the round keeps its length in cycles and the other clusters' rates do not
change, as long as no launch slips. This holds also for a cluster that its
credits, its answer allowance or its answer room limit, because its held
turn takes as many slots as its weight, its allowance grows only with its
own slots and its answer entries are its own (section 10.3). Each held slot is counted in ``SLOT_IDLE``, and the idle
slots of a draining or fenced cluster are not. While the classes are backlogged
and no credit or allowance holds them, the link carries 8 payload flits
every ``S`` cycles. A SCAN packet shorter than 9 flits takes a whole slot but is
charged only its flits. ``S = 9`` gives the full link rate for wafer sort,
with no bound on the change of the other rates when a cluster is fenced.

A weight written while traffic runs takes effect at the class's next
quantum or idle run. A weight of 0 is refused. A cluster can have at most 4
SCAN packets in flight (section 7). A cluster whose credit loop is longer
than its turn fills fewer slots of each turn with packets and the rest with
held slots, so its share of slots stays in proportion to its weight while
its payload falls. The time from a launch to its credit depends on the
route, the load of the mesh and the cluster's scan ``ready``, and is not
specified, so which slots of a turn are held is free. Only their number in a
round follows the rules above.

The shares above hold for up to 8 admitted clusters at weights 1 to 4 and a
read latency of 100 cycles. With more admitted clusters the 32 staging slots
cannot give every cluster its 4 packets (section 14.3), a cluster whose next
packet has not landed is passed, and the shares move towards an even split.
With 16 admitted clusters on chains of 3 cells or more, every cluster gets
about 6.25% of the link, whatever its weight. On shorter chains the split is
not specified.

10.5 Fencing
------------

Each cluster has a fence, drain and timeout state machine with the states
ACTIVE, DRAINING and FENCED. ``fence_o`` to the cluster's NI is high in
DRAINING and FENCED. An ACTIVE cluster starts to drain on any of these
causes:

* a fall of its synchronized ``pwr_ok_i``, or a low synchronized
  ``pwr_ok_i`` while the cluster has a job in any state,
* a progress timer of one of its units reaching ``PROGRESS_TIMEOUT``,
* its job timer reaching ``JOB_TIMEOUT`` (when that is not zero),
* a host write of ``CL_CTRL`` with the fence bit.

The synchronizer of ``pwr_ok_i`` resets to 0, so a cluster that is off
when the fabric leaves reset is not fenced until a job is ready for it.

Each unit of a cluster other than the LRC has its own progress timer. The
LRC has none, because it is never fenced and a repair chain load can take
longer than the timeout. The timer of a unit runs
while that unit has a command that is not answered or, for the scan host,
while the cluster has a SCAN packet that is not credited. It is cleared when
it stops running and restarts from zero on each of that unit's own answers,
on each ``HEARTBEAT`` naming the unit and, for the scan host, on each SCAN
credit. Traffic of another unit, such as register reads of a hung cluster,
never restarts it. While all SCAN credits of a cluster are home the scan
timer does not run, because a scan host waiting for data from the hub is not
hung. A timer expires when its count reaches or exceeds
``PROGRESS_TIMEOUT``, and the job timer likewise with ``JOB_TIMEOUT``, so a
timeout lowered below a running count takes effect at once.
``PROGRESS_TIMEOUT`` takes 1,024 to 65,535 cycles, which leaves 512 cycles
for a heartbeat sent every 512 cycles to reach the scheduler.

In DRAINING no packet is chosen for the cluster. A packet chosen or taken
before the cycle in which the cluster entered DRAINING is still sent whole.
The NI sinks every CTRL and SCAN packet that reaches it, returns its credits
and answers each command (section 8.5). When all 4 CTRL and 4 SCAN credits
of the cluster are home and no command of the REGS, SCAN or MBIST unit is
outstanding, the cluster is FENCED. An LRC command is answered by the LRC
and does not hold the drain. In that cycle its
admitted job ends with status FENCED, its cost is released, and interrupt
bit 1 is raised. A release written to ``CL_CTRL`` while the cluster is
FENCED is held pending and takes effect in the first cycle in which the
synchronized ``pwr_ok_i`` and the cluster's ``chain_loaded`` are both high.
The cluster is then ACTIVE, its timers are cleared and its fence causes
read zero. A release written in any other state is refused with an error.

10.6 Scheduler registers
------------------------

The scheduler's registers for jobs, sharing and fencing are listed below.
Reads are allowed to both hosts, and writes need the lock (section 9.1).

==========  ======================  ====  ==================================================================
Address     Name                    Type  Contents
==========  ======================  ====  ==================================================================
0x104       ``PROGRESS_TIMEOUT``    RW    [15:0] progress timeout in cycles, reset 1,024. A write below
                                          1,024 is refused.
0x108       ``POWER_BUDGET``        RW    [11:0] shift-power budget, reset 4,095
0x10C       ``HOST_WEIGHT``         RW    [3:0] weight of the host class, reset 1. A write of 0 is refused.
0x110       ``JOB_TIMEOUT``         RW    [31:0] job timeout in cycles from admission, 0 disables, reset 0
0x114       ``JOB_STATUS``          RO    [12:0] sum of admitted costs, [20:16] jobs admitted, [28:24] jobs
                                          ready
0x118       ``FENCE_STATUS``        RO    [15:0] cluster ``c`` FENCED, [31:16] cluster ``c`` DRAINING
0x11C       ``SLOT_CTRL``           RW    [3:0] SCAN slot length ``S`` in cycles, 9 to 15, reset 13. A write
                                          below 9 is refused. An accepted write clears
                                          ``SLOT_STATUS[15:0]`` and ``SLOT_IDLE[15:0]``.
0x120       ``SLOT_STATUS``         RO    [15:0] SCAN launches that slipped since reset or the last accepted
                                          write of ``SLOT_CTRL``, saturating at 65,535, [19:16] length of
                                          the slot last started
0x124       ``SLOT_IDLE``           RO    [15:0] held slots placed since reset or the last accepted write of
                                          ``SLOT_CTRL``, saturating at 65,535
0x480+4c    ``CL_WEIGHT[c]``        RW    [3:0] weight of cluster ``c``, reset 1. A write of 0 is refused.
0x4C0+4c    ``CL_CTRL[c]``          RW    Write: [0] release, [1] fence. Read: [1:0] state (0 ACTIVE,
                                          1 DRAINING, 2 FENCED), [2] release pending, [7:4] causes since
                                          the last release (4 power, 5 progress timer, 6 job timer, 7 host),
                                          [11:8] units whose timer expired, bit ``unit_e``, [13:12] job state
                                          (0 none, 1 ready, 2 admitted, 3 ending)
==========  ======================  ====  ==================================================================

A write of ``CL_CTRL`` with both bits set is refused. A fence bit written to
a cluster that is not ACTIVE changes nothing and answers without error. Power
and timer causes are recorded in every state. Bits [31:4] of ``SLOT_CTRL``
are ignored on a write and read zero. A slip is counted in the cycle in
which its late head is handed to the NI, and a slip counted in the cycle of
an accepted ``SLOT_CTRL`` write is added after the clear. A held slot is
counted in the cycle after the round robin places it, and one placed in the
cycle of an accepted ``SLOT_CTRL`` write is counted after the clear. Bits
[31:16] of ``SLOT_IDLE`` read zero.

11. Contention outcomes
=======================

Where two requests can meet on one register or resource, the outcome is given
below.

============================================  ================================================
Case                                          Outcome
============================================  ================================================
JTAG and APB claim the lock in one cycle      APB owns the lock, JTAG's claim is DENIED
APB breaks the lock during a JTAG staging     JTAG staging cleared, JTAG commit DENIED
JTAG and APB write one register in one cycle  Both executed if allowed, APB first
JTAG access in flight at a fabric reset       Answered ABORTED, never executed
Two heads for one output in one cycle         Round-robin over inputs, loser waits
Two heads of one VNET in one input            Older head takes a VC first (section 5.4)
Two hosts' pending packets for one cluster    Order is free, each waits for credits
Command for a unit with one outstanding       Waits in the scheduler until the answer
Budget written while jobs are ready           Every ready job above the new budget ends ERROR
Two jobs ready in one cycle                   Lower cluster index counts as older
Release written in the cycle a fence starts   Fence first, the release is refused
Fence cause while the cluster drains          Cause recorded, state unchanged
Answer of a job and end of drain in a cycle   Answer queued ahead of the end event
Host SCAN packet for a cluster with a job     Waits until the job has ended
Credit back in the cycle a held slot is       The slot stays idle, the credit serves the next
placed                                        decision
Fence of a cluster whose held slot is queued  The held slot is completed, the fence's idle run
                                              comes at the next arrival
Slot placed for a cluster in the cycle it     Allowance cleared, the slot adds nothing
leaves ACTIVE or its job leaves Admitted      (section 10.3)
``SLOT_CTRL`` written in the cycle a slot is  The slot is judged with the old ``S`` and adds
placed                                        it to its cluster's allowance
MBIST wait at its 64th heartbeat with         The run starts, ABORTED under abort or low
``repair_ready``, abort or low power          power, and the command does not end BUSY
Load requested at the last edge of an MBIST   Starts after the run and does not hold the
run (``m + 8``, section 8.4)                  run's ``COMPL`` unless ``repair_ready`` was
                                              already low
``SLOT_CTRL`` written while packets launch    Slot in progress keeps its length, later
                                              slots take the new one
Slip in the cycle of a ``SLOT_CTRL`` write    Count cleared, then the slip counted
Host CTRL packet in the cycle of a launch     Both handed to the NI, the launch on time
Two open SCAN packets for one cluster         Delivered in the order of their launches
Fence or power fall while a SCAN packet of    Packet sent whole by the controller, sunk
the cluster is open                           to its tail by the cluster NI
Grant while a fuse commit runs                Record waiting, programmed by the same commit
Relocation while a fuse commit runs           Replacement programmed by the same commit
Fuse commit before the boot has ended         Refused with ERROR, ``fuse_commit_refused`` set
Fuse commit while one runs                    Refused with ERROR, ``fuse_commit_refused`` set,
                                              the running commit unchanged
``ALLOC_FUSE_TIMING`` written in a commit     Refused with ERROR, nothing changes
``ALLOC_FUSE_TIMING`` written in an access    Accepted, used from the next macro access
Program on grant cleared during a record      The record is finished, no other is started
Settings commit while a fuse commit runs      Both run, a relocation waits for the check
Grant answered while a fuse commit is active  The record is programmed by that commit
Fabric reset while a fuse commit runs         Commit ends, every record blank, complete or
                                              lost at the next boot (section 12.3)
============================================  ================================================

12. Fuse records
================

12.1 Layout and check code
--------------------------

A fuse record is 32 bits, laid out as ``fuse_record_t``: a 6-bit SEC-DED
check field in [31:26], a reserved zero bit in [25], the valid marker stored
three times in [24:22], the owner cluster in [21:18] and the repair
(``repair_t``) in [17:0]. The Mailbox Protocol document gives the repair
layout.

The check field is an extended Hamming code over the 26 data bits [25:0].
Data bit ``j`` takes position ``p(j)`` of a 31-bit Hamming word, where
``p(0), p(1), ...`` are the numbers 3, 5, 6, 7, 9, 10, ..., 31 that are not
powers of two. Check bit ``26+i`` (``i`` = 0 to 4) is the XOR of every data
bit whose position has bit ``i`` set. Bit 31 makes the parity of the whole
record even. A blank record is all zero and is a valid code word.

When a record is read, the syndrome ``s`` is the XOR of ``p(j)`` over every
data bit ``j`` that reads one and of ``2^i`` over every check bit ``26+i``
that reads one, and ``q`` is the parity of all 32 bits. The decode is given
below.

=============  ===========================================================
Syndrome       Result
=============  ===========================================================
s = 0, q = 0   No error
q = 1          One error, corrected: bit 31 if s = 0, check bit ``26+i`` if
               s = 2^i, otherwise the data bit ``j`` with p(j) = s
s /= 0, q = 0  Uncorrectable
=============  ===========================================================

12.2 Boot read
--------------

After reset the allocator reads every record of the build in record order,
one request at a time, and classifies each raw record as listed below. The
first row that applies decides.

===  =====================================================  ==============
#    Raw record                                             Class
===  =====================================================  ==============
1    All 32 bits zero                                       free
2    Fewer than two of the bits [24:22] set                 lost
3    Uncorrectable                                          lost
4    After correction: marker not 3'b111, reserved bit      lost
     set, owner not a cluster of the build, or SRAM not
     below ``Srams``
5    Owner already holds 28 records of lower index          lost
6    Otherwise                                              owned by its
                                                            owner
===  =====================================================  ==============

Row 2 is judged on the raw bits, so a record whose programming stopped
before the markers were blown is never corrected into a valid one. The
shadow keeps the corrected record of every owned record and the raw record
of the others. No request enters the allocator and no setting is accepted
before the boot read and the boot distribution have ended (Mailbox Protocol,
section 5). Requests wait in the allocator network interface's inbound REQ
queue, and a settings commit before that is rejected.

12.3 Programming
----------------

A granted record is owned, counted and distributed in its answer at once,
and is marked waiting in ``ALLOC_STATE`` until it has been programmed.
``ALLOC_FUSE_CTRL[0]`` (program on grant) selects when waiting records are
programmed. With the bit set, they are programmed behind the answers. With
it clear, which is the reset value, they stay unprogrammed until a host
starts a fuse commit (section 13.4). Either way the lowest waiting record is
programmed first, one record at a time, and answers never wait for fuse
pulses.

Programming a record takes the steps below. The retry limit ``L`` is read
from ``ALLOC_FUSE_CTRL[6:4]`` when the record starts, and a round count
starts at zero.

1. Pulse every bit of the target record that is one, except [24:22], in
   ascending bit order.
2. Read the record back. If a bit other than [24:22] reads one where the
   target has zero, go to step 5. If a bit other than [24:22] that the
   target has at one reads zero, then while the round count is below ``L``
   increment it, pulse every such bit again in ascending order and repeat
   step 2, and otherwise go to step 5.
3. Pulse bits 22, 23 and 24, in that order.
4. Read the record back. While one of the bits [24:22] reads zero and the
   round count is below ``L``, increment the round count, pulse every such
   marker bit again in ascending order and read the record back again.
5. Classify the last record read as the boot read would (section 12.2, rows
   1 to 4). If it is owned with data equal to the target after correction,
   the record is programmed. Otherwise it has failed.

A record is therefore judged as the next boot will read it. A record that
reaches step 5 from step 2 has no marker blown by its programming and
normally reads free or lost, so it fails. With one marker bit stuck at zero
the record reads with two markers and one corrected error, and it is
programmed and kept. With two stuck it reads lost and fails. A record that
is programmed is never also relocated, and a failed record is never read at
the next boot as its target. A record that took at least one retry round is
counted once in ``ALLOC_FUSE[23:16]``, whether it is then programmed or
fails.

A programmed record is marked owned and counted in ``ALLOC_FUSE[7:0]``. A
failed record is marked lost, counted in ``ALLOC_FUSE[15:8]`` and never used
again, and its owner keeps its repair and its count of owned records. Its
shadow holds the last record read. The repair is then programmed into
another record: the allocator takes the lowest free record with the
find-first of its grant stage in a cycle that holds no request, writes the
owner and repair into its shadow and marks it waiting. The replacement is
programmed like any waiting record, by the fuse commit that is running or,
with program on grant set, behind the answers. If no record is free, the
repair stays unprogrammed for this boot, the ``fuse_no_spare`` bit is set and
interrupt bit 6 is raised. Either way the loss counts as a record lost after
boot (Mailbox Protocol, section 4.1).

A fabric reset ends programming at once, and every record still waiting is
lost to this boot. A record whose programming had not started is blank, so
the next boot reads it as free, and its owner's repair is lost with the
owner's LRC entries. The next boot's test finds the fault again and the
cluster requests a record again. The markers of a record are blown last, one
at a time, and only after every other bit has read back as the target, so a
record whose programming the reset cut reads as free (no bit blown), lost
(fewer than two markers) or owned with its full data (two markers, the third
corrected by the check code), and never as a wrong valid record. A pulse cut
by the reset may leave its bit weak, which changes only which of these three
the record reads as.

13. Allocator
=============

13.1 Grants and answers
-----------------------

The allocator answers the spare requests of every cluster by the rules of the
Mailbox Protocol document: classification by sequence number (section 3.2),
the grant rule (section 4.1), the ceiling of 28 records (section 4.2), the
boot distribution (section 5) and the pipeline (section 6). It accepts one
request every cycle while its answers drain. Each cluster has its own shared
pool cap, so row 3 of the grant rule compares owned(c) with
quota(c) + cap(c).

13.2 Settings
-------------

A host writes the staged quota and cap of every cluster in
``ALLOC_SETTING[c]`` and commits them all at once with ``ALLOC_CTRL[0]``. A
commit is accepted only after the boot distribution has ended, and only if
every staged quota is at most 28 and the sum over clusters of
max(quota, owned) is at most the usable records (all records less the lost
ones). Otherwise it is rejected, the active setting stays and
``settings_reject`` is set. The commit waits for the request pipeline to
empty, holds requests out while it is applied, and ``commit_pending`` is high
meanwhile. The staged setting is checked and applied as it stands when the
pipeline has emptied, and a commit written while another is pending has no
further effect. ``ALLOC_ACTIVE`` shows the active setting and the records
owned.

13.3 Status and interrupts
--------------------------

The fields of ``ALLOC_STATUS`` (``alloc_status_t``) are listed below. Sticky
bits are cleared by ``ALLOC_CTRL[1]``, and a condition that still holds sets
its bit again in the next cycle. Bits [31:9] read zero.

======  =======================  ================================================
Bit     Name                     Meaning
======  =======================  ================================================
0       ``boot_done``            Boot read and boot distribution ended
1       ``settings_reject``      Last settings commit rejected (sticky)
2       ``reserve_broken``       Free records fell below the unused quota, or a
                                 grant found no free record (sticky)
3       ``protocol_error``       Malformed REQ packet dropped (sticky)
4       ``fuse_no_spare``        A failed record found no replacement (sticky)
5       ``fuse_busy``            Records waiting for programming
6       ``commit_pending``       A settings commit waits for the pipeline
7       ``fuse_commit_active``   A fuse commit runs
8       ``fuse_commit_refused``  A fuse commit was refused (sticky)
======  =======================  ================================================

Interrupt bit 6 (allocator error) is raised when ``reserve_broken`` or
``fuse_no_spare`` goes from clear to set, a clear that the condition sets
again included. Interrupt bit 7 (fuse programming
done) is raised once when a fuse commit ends. Outside a fuse commit it is
raised when a record's programming ends, as programmed or failed, and no
record is left waiting. The refusal of a fuse commit raises no interrupt.

13.4 Fuse commit and timing
---------------------------

The registers of fuse programming are listed below with their fields and
reset values. Writes need the lock like every other write (section 9.1).
Reserved bits read zero and ignore what is written to them.

=======================  =======  ======================  =====  ==============================================
Register                 Bits     Field                   Reset  Description
=======================  =======  ======================  =====  ==============================================
``ALLOC_FUSE_CTRL``      [0]      ``program_on_grant``    0      Program waiting records behind the answers
                         [6:4]    ``retry_limit``         0      Retry rounds a record, 0 to 7
``ALLOC_FUSE_COMMIT``    [0]      ``start``               --     Start a fuse commit, write only, reads zero
``ALLOC_FUSE_TIMING``    [5:0]    ``read_strobe``         63     Read strobe in cycles
                         [13:8]   ``program_pulse``       63     Program pulse in cycles
                         [19:16]  ``recovery``            15     Strobe low after a pulse, in cycles
``ALLOC_FUSE_RESULT``    [7:0]    ``programmed``          0      Records programmed by the last commit
                         [15:8]   ``retried``             0      Records of it that took a retry round
                         [23:16]  ``relocated``           0      Records of it that failed and were marked lost
=======================  =======  ======================  =====  ==============================================

A fuse commit is started by a write of ``ALLOC_FUSE_COMMIT`` with bit 0 set.
Note that it is unrelated to the settings commit of ``ALLOC_CTRL[0]``. The
fuse commit clears ``ALLOC_FUSE_RESULT``, sets ``fuse_commit_active`` and
programs every waiting record, lowest first. Records granted or relocated
while it runs become waiting and are programmed by the same commit. The
commit ends when no record is waiting and no record is being programmed.
Then ``fuse_commit_active`` falls, ``ALLOC_FUSE_RESULT`` holds its final
counts and interrupt bit 7 is raised. A commit that finds no record waiting
ends within 4 cycles of its write with zero counts. Every record whose
programming ends while the commit is active is counted in
``ALLOC_FUSE_RESULT``, and each count saturates at 255. Requests are answered
as usual while a commit runs, and the commit never holds the request
pipeline.

A fuse commit written before ``boot_done`` is set, or while another fuse
commit is active, is refused: the write answers ERROR (PSLVERR on APB),
``fuse_commit_refused`` is set and nothing else changes. A write of
``ALLOC_FUSE_COMMIT`` with bit 0 clear has no effect.

``program_on_grant`` is read each time the fuse controller picks the next
waiting record, so a change leaves a record in progress to finish, and with
the bit cleared no further record is started outside a commit. A fuse commit
programs every waiting record whatever the bit. ``retry_limit`` is read when
a record starts.

``ALLOC_FUSE_TIMING`` gives the macro's times (section 3.4) in ``clk_i``
cycles. Its reset values are the longest that the macro allows. A write is
refused with ERROR, and changes nothing, while a fuse commit is active, or if
it sets ``read_strobe`` or ``program_pulse`` to zero or ``recovery`` below 2.
Values below the macro's minimum times are accepted, and the macro then
behaves as section 3.4 gives. An accepted write takes effect at the next
macro access, so an access in progress keeps its times. This holds for the
accesses of the boot read and of programming on grant too.

13.5 Reset
----------

A fabric reset clears the shadow, the accounting, the settings (every quota
and cap zero) and the per-cluster mailbox state, ends fuse programming and
any fuse commit, returns ``ALLOC_FUSE_CTRL``, ``ALLOC_FUSE_TIMING`` and
``ALLOC_FUSE_RESULT`` to their reset values and starts the boot read again.
The fuse macro keeps its contents, and what the next boot reads of a record
cut in mid-programming is given in section 12.3. No strobe is raised while
the fabric is in reset. Until the boot read has classified a record, the
record reads as free in ``ALLOC_STATE`` and ``ALLOC_COUNTS``.

14. Pattern DMA
===============

14.1 Descriptor rings
---------------------

Each cluster has its own ring of job descriptors in memory, so one
cluster's queued jobs never hold back another's. A ring is ``RING_SIZE``
descriptors of 32 bytes from ``RING_BASE``. Software writes descriptors at
the tail and then advances ``RING_TAIL``. The DMA fetches the descriptor at
the head while the ring is enabled, not stopped and the head differs from
the tail, and advances the head after the job's status has been written
back. Head and tail are indices that wrap from ``RING_SIZE - 1`` to 0, so a
ring holds at most ``RING_SIZE - 1`` jobs.

The DMA checks a fetched descriptor and passes a well-formed one to the
scheduler, where it becomes the cluster's ready job (section 10.2). It may
fetch the next descriptor of the ring while the current job runs, but that
job becomes ready only after the current job's status write has been
answered.

14.2 Descriptor
---------------

A descriptor is eight 32-bit little-endian words, laid out as
``pdma_desc_t``. The DMA reads words 0 to 3 in one beat and writes words 4
and 5 when the job ends. It never reads or writes words 6 and 7.

======  ===========  ==================================================================
Word    Name         Contents
======  ===========  ==================================================================
0       ``addr``     Byte address of the pattern data, 64-byte aligned
1       ``length``   Length of the pattern data in bytes
2       ``setup``    Chain set-up, as ``scan_setup_fields_t``: [10:0] ``L - 1``,
                     [26:11] ``N``, [31:27] zero
3       ``ctrl``     [11:0] shift-power cost, [15:12] zero, [16] interrupt at the end,
                     [17] stop the ring after this job, [31:18] zero
4       ``status``   Written at the end: [2:0] ``status_e``, [6:3] zero, [7] done,
                     [15:8] cause (``job_cause_e``), [31:16] failing patterns, saturating
5       ``results``  Written at the end: results received
======  ===========  ==================================================================

A descriptor is malformed when any of the following holds. A malformed
descriptor is ended with status ERROR and cause MALFORMED without any data
read and without reaching the scheduler.

* ``addr`` is not a multiple of 64.
* ``length`` is not ``8 * (N + 1) * L``, or ``addr + length`` is above 2^32.
* ``N`` is zero, or a zero field of ``setup`` or ``ctrl`` is not zero.
* The cost is zero.

``length`` is never zero in a well-formed descriptor, because ``N`` and
``L`` are at least 1.

The end status is decided in the following order. It is ERROR when an error
was recorded for the job, and the first error recorded gives the cause. It
is FENCED when the scheduler ended the job as FENCED (section 10.5). It is
ERROR with cause RESULTS when the job received other than ``N`` results, FAIL
when some results failed, and OK otherwise. The causes are listed below.

=====  ================  ==========================================================
Code   Cause             Meaning
=====  ================  ==========================================================
0      NONE              Status OK, FAIL or FENCED
1      MALFORMED         The descriptor is malformed
2      OVER_BUDGET       The cost is above ``POWER_BUDGET``
3      AXI_DESC          Error response on the descriptor read
4      AXI_DATA          Error response on a pattern data read
5      AXI_LOG           Error response on a log record write
6      AXI_STATUS        Error response on the status write (shown in ``RING_CTRL``)
7      SCAN_ERROR        A ``COMPL`` with status ERROR for one of the job's packets
8      RESULTS           The job ended with other than ``N`` results
=====  ================  ==========================================================

14.3 Job packets
----------------

A job sends one ``SCAN_SETUP`` and then ``ceil((N + 1) * L / 8)``
``SCAN_DATA`` packets. Every packet of a job carries ``dst`` the cluster's
endpoint, ``src = (0,0,EP_CTRL)`` and the descriptor's ring index as its
tag. The ``SCAN_SETUP`` has the descriptor's ``setup`` word as its fields.
Slice ``i`` of the run is the 64-bit little-endian word at ``addr + 8i``,
laid out as ``scan_slice_t``. Each ``SCAN_DATA`` packet carries the next 8
slices, or the slices left for the last one, so its length is 9 flits
except for the last.

Each 64 bytes of pattern data is read by one AXI read of four beats into a
staging slot, and each slot becomes the payload of one ``SCAN_DATA`` packet.
The staging buffer has 32 slots of 64 bytes. A data read is issued only
with a free slot reserved for it. Each admitted cluster holds a list of its
packets landed or being fetched, and has a refill target of 4 packets for
each unit of its ``CL_WEIGHT``, at most 16. Free slots go to admitted
clusters whose job has data left to read, first to those whose list is
below 4 packets, in turn, and then to the cluster of largest need, up to 16
packets each. The need is ``target + 16 - list``, and the lower cluster
index wins a tie. Which cluster a single read at this second level goes to
is free, and a test judges the levels at which the lists settle. Refill
therefore keeps every admitted cluster at 4 or more packets landed or being
fetched whenever its job has data left to read, and shares the rest of the
buffer by weight, so every admitted cluster has two or more ready packets when the
round robin reaches it once the staging buffer has filled, that is once
every admitted cluster holds its 4 slots and their first reads have landed.
This holds for up to 8 admitted clusters at weights 1 to 4 and a read
latency of 100 cycles. Descriptor data has its own buffer, and ``r_ready``
is high for every beat whose destination is reserved.

The ``SCAN_SETUP`` is offered with length 1 and 1 answer. Each
``SCAN_DATA`` packet is offered with a count of the results that it can
cause (``pkt_info.answers``), and the scheduler reserves that many job event entries until the packet's
credit (section 10.3). The job's ``SCAN_DATA`` packets are numbered from 0,
and packet ``p`` carries slices ``8p`` to ``8p + s - 1``, where ``s`` is 8
or, for the last packet, the slices left. Window ``k`` of the run ends at
slice ``(k + 1) * L - 1``, and the end of every window ``k >= 1`` causes the
result of pattern ``k - 1`` (section 8.3).

When ``L`` is at least 8, a packet holds at most one window end and the
count is exact. It is 1 when the packet carries the last slice of a window
``k >= 1`` and 0 otherwise. The packets that lie wholly in window 0, and the
packet that carries the last slice of window 0, therefore give 0. The last
packet carries the last slice of window ``N`` and gives 1, whether it is
short or not. The counts of a job add up to ``N``. They depend only on the
packet's number within its job, so they start again from packet 0 with every
job, however the ring's previous job ended. The following example has
``L = 9`` and ``N = 3``, which makes 36 slices in 5 packets.

======  ========  ============  ======
Packet  Slices    Window ends   Count
======  ========  ============  ======
0       0 to 7    none          0
1       8 to 15   8 (window 0)  0
2       16 to 23  17            1
3       24 to 31  26            1
4       32 to 35  35            1
======  ========  ============  ======

When ``L`` is below 8, every ``SCAN_DATA`` packet of the job, the last one
included, gives the bound ``1 + floor(7 / L)`` listed below.

====================  ===  ===  ===  =======
``L``                 1    2    3    4 to 7
====================  ===  ===  ===  =======
Count of each packet  8    4    3    2
====================  ===  ===  ===  =======

A packet's reservation lasts until its credit, so a job with ``L`` below 8
can be limited by its cluster's 16 answer entries (section 10.3).
A packet with a count of
0 is sent without waiting for room in the job event queue.

A packet that is given 0 can still cause one answer. When an abort of the
scan host (section 8.5) ends the run while packets of the job are still on
their way, a later packet that reaches the scan host after the abort has
ended is outside a run and is answered with a ``COMPL`` of status ERROR
(section 8.3). This happens only to a cluster whose power fell during the
job, and the cluster is fenced for it. Such an answer is charged as section
10.3 describes, and when it finds no reservation it never reaches the DMA,
so the job's result count does not change.

14.4 Miscompare log
-------------------

Every ``SCAN_RESULT`` of a job with its fail bit set is written to the log
ring as one 16-byte record, in the order the results arrive. The ring is
``LOG_SIZE`` records from ``LOG_BASE``. The DMA writes at ``LOG_TAIL`` and
software reads from ``LOG_HEAD``. A record that would make the tail equal to
the head is dropped and counted in ``LOG_DROPPED``, so the ring holds at
most ``LOG_SIZE - 1`` records. Records wait for the write channel in a
buffer of 8. A record that finds the buffer full is also dropped and
counted, so that a slow memory never holds back the job events of other
clusters. A record whose write is answered with an error keeps its ring slot and
its sequence number. A ring with ``LOG_SIZE`` below 2 drops every
record. The record is laid out as ``pdma_log_t``, as follows.

======  ==================================================================
Word    Contents
======  ==================================================================
0       [3:0] cluster, [7:4] zero, [15:8] ring index of the job, [31:16]
        pattern (from the result)
1       [11:0] failing bits (from the result), [31:12] zero
2       ``addr`` (word 0) of the job's descriptor, the address of its
        pattern data
3       Sequence number (``seq_number``): failing results seen since reset, dropped ones
        included, starting at 0 and wrapping at 2^32
======  ==================================================================

A job's status is written only after every log write of the job has been
answered.

14.5 Job end and errors
-----------------------

The DMA takes the scheduler's job events in order, one in every cycle, and
never waits on an AXI transfer to take one. It counts each result
and each failing result of a job, writes failing results to the log and, at
the job's end event, writes words 4 and 5 of the descriptor with one beat of
strobe 0x00FF at ``descriptor + 16``. It then advances the head, pulses
interrupt bit 4 if the descriptor asks for it and the status is not ERROR,
or bit 5 if the status is ERROR, and fetches the next descriptor.

An AXI error response (SLVERR or DECERR) on any beat of a descriptor or
data read, or on a log write, ends the job of that descriptor, data or record
with status ERROR and the access's cause. An error on a descriptor read ends
that descriptor's job without a data read, after any job of the ring before
it has ended. From the cycle after a data or log error response the DMA
issues no further read for the job and offers no further packet of it. A
take that arrives in that cycle is of the packet offered in the cycle of the
error, and it is served before the job's remaining staged slots are freed in
the next cycle. ``job_stop`` follows the rules of section 14.8, and a packet
taken before it is streamed whole. The job then ends as
in section 10.2. An error on the status write is shown in ``RING_CTRL`` as
status ERROR with cause AXI_STATUS and bit 24. It counts as an ERROR end,
raises bit 5 instead of bit 4 and stops the ring. After any job that ends
ERROR, and after a job with the stop bit, the ring stops until software
restarts it, and a restart written in the cycle in which such a job ends
is overridden by the stop. Other rings go on. A data read error that
returns after the job's end event is only counted in ``PDMA_COUNTS``. A log
write error that returns after the end event still ends the job ERROR,
because its status is written only after its log writes are answered. A ``COMPL`` of unit SCAN with
a status other than ERROR counts neither as a result nor as an error. A
``COMPL`` with status ERROR that is a job's first answer is the answer to
its ``SCAN_SETUP`` (section 10.2), because the scan host answers a set-up
before any result of the run it starts. Any later one records SCAN_ERROR.
A job whose scan run a power fall aborted ends FENCED, or ERROR with cause
SCAN_ERROR when the scan host's ``COMPL`` is charged to one of its packets.
Which of the two it takes is free.

14.6 AXI use
------------

The master uses ID 0 for every transfer, INCR bursts of 16-byte beats
(``size`` 4), ``cache`` 0b0011 and ``prot`` 0. A descriptor read is 1
beat, a data read 4 beats, and a log or status write 1 beat. At most 16
reads are outstanding, counted from the ``AR`` handshake to the last ``R``
beat, and at most 4 writes, counted from the ``AW`` handshake to the ``B``
response. The master raises ``aw_valid`` and ``w_valid`` of one write
together and never drops a valid before its handshake. ``r_ready`` and
``b_ready`` may be low in any cycle.

No transfer is issued or accepted while ``rst_ni`` is low, and every valid
and ready output is then low. The memory side must be reset with the fabric
(it is AXI's ``ARESETn``), so that no response is outstanding when the
fabric leaves reset.

14.7 DMA registers
------------------

The DMA's registers are listed below. ``c`` runs over the build's clusters,
and entries of other clusters are unmapped. Writes need the lock
(section 9.1).

==========  ======================  ====  ==================================================================
Address     Name                    Type  Contents
==========  ======================  ====  ==================================================================
0x600       ``PDMA_STATUS``         RO    [4:0] reads outstanding, [12:8] most reads outstanding since the
                                          last clear, [21:16] staging slots in use, [24] log ring full
0x604       ``PDMA_CTRL``           WO    [0] clear the most reads outstanding and the counts of
                                          ``PDMA_COUNTS``
0x608       ``PDMA_COUNTS``         RO    [7:0] AXI error responses (each R beat and B response with
                                          SLVERR or DECERR), [15:8] malformed descriptors, [23:16] jobs
                                          ended ERROR, each saturating
0x60C       ``PDMA_JOBS``           RO    [15:0] jobs whose status write was made, malformed ones
                                          included, wrapping
0x610       ``LOG_BASE``            RW    [31:4] log ring base, [3:0] zero, reset 0
0x614       ``LOG_SIZE``            RW    [15:0] records in the log ring, reset 0. A write also sets
                                          ``LOG_HEAD`` and ``LOG_TAIL`` to 0. The ring reads full while
                                          the size is below 2.
0x618       ``LOG_HEAD``            RW    [15:0] next record that software reads. A value at or above
                                          ``LOG_SIZE`` is refused.
0x61C       ``LOG_TAIL``            RO    [15:0] next record that the DMA writes
0x620       ``LOG_DROPPED``         RO    [15:0] records dropped, saturating, cleared by ``PDMA_CTRL``
0x700+16c   ``RING_BASE[c]``        RW    [31:5] ring base, [4:0] zero. Refused while the ring is enabled
                                          or a job of it is in progress.
0x704+16c   ``RING_SIZE[c]``        RW    [8:0] descriptors in the ring, 2 to 256. A write also sets head
                                          and tail to 0. Refused while enabled, while a job is in
                                          progress, or out of range.
0x708+16c   ``RING_TAIL[c]``        RW    [7:0] next descriptor that software writes. A value at or above
                                          ``RING_SIZE`` is refused.
0x70C+16c   ``RING_CTRL[c]``        RW    Write: [0] enable, [1] disable, [2] restart after a stop.
                                          Read: [7:0] head, [8] enabled, [9] stopped, [10] job in progress,
                                          [13:11] last end status, [23:16] last cause, [24] status write
                                          failed
==========  ======================  ====  ==================================================================

A ``RING_CTRL`` write with both enable and disable set is refused. Writes
to read-only registers are ignored and answered without error, and the low
bits of ``LOG_BASE`` and ``RING_BASE`` that must be zero are ignored on a
write. An error on a descriptor read writes status ERROR with cause
AXI_DESC to words 4 and 5, advances the head and stops the ring, like a
malformed descriptor. A ring
is disabled at reset, with base, size 2, head and tail 0. Disabling a
ring stops further fetches. A job in progress runs to its end and its status
is written. A restart clears the stopped bit and the status-write bit.

14.8 Interface between the scheduler and the DMA
------------------------------------------------

The scheduler and the DMA are joined inside the hub by the signals listed
below. All are synchronous to ``clk_i``. Per-cluster signals are indexed by
cluster.

========================  ======  ========================  ==================================================
Signal                    From    Type                      Description
========================  ======  ========================  ==================================================
``job_valid[c]``          DMA     logic [C-1:0]             A well-formed job offered for admission, held until
                                                            ``job_admit[c]`` or the job's end event
``job_cost[c]``           DMA     logic [C-1:0][11:0]       Its cost, stable while ``job_valid[c]``
``job_admit[c]``          sched   logic [C-1:0]             One-cycle pulse: the job is admitted
``job_stop[c]``           DMA     logic [C-1:0]             One-cycle pulse: no further packet of the job
                                                            will be offered (error)
``pkt_valid[c]``          DMA     logic [C-1:0]             The next packet of the admitted job is ready
``pkt_info[c]``           DMA     ``pdma_pkt_t`` [C-1:0]    Its length, results it can cause, and last flag
``take_valid``            sched   logic                     Take the packet of cluster ``take_cluster``
                                                            offered in the cycle before, from a flop
``take_cluster``          sched   logic [3:0]               From a flop
``flit_valid``            DMA     logic                     Flit of a taken packet
``flit_ready``            sched   logic                     The scheduler takes it
``flit``                  DMA     ``pkt_flit_t``            Packets whole and in the order taken
``event_valid``           sched   logic                     Job event (answer or end)
``event_ready``           DMA     logic
``event``                 sched   ``job_event_t``
``cl_weight[c]``          sched   logic [C-1:0][3:0]        ``CL_WEIGHT`` of each cluster, from a flop, for the
                                                            refill targets (section 14.3)
========================  ======  ========================  ==================================================

The scheduler chooses a packet in a cycle in which ``pkt_valid`` of the
cluster is high, and registers its take, so ``take_valid`` and
``take_cluster`` are high in the next cycle. A take therefore names the
packet that the DMA offered in the cycle before the take. In the cycle of
the take ``pkt_valid`` and ``pkt_info`` still show that packet, because the
DMA has not yet seen the take, and they describe the packet after it from
the cycle after the take on. The scheduler treats the offer in the cycle
after a choice as taken and never chooses one cluster in two consecutive
cycles, so two takes of one cluster are at least two cycles apart. At most
two taken packets are not yet fully streamed.

The DMA carries out every take that it receives. This includes a take whose
offer was withdrawn in the cycle of the take after a data or log error
(section 14.5), because the scheduler has already queued the packet's flits
and spent its credit and reservation. The packet is streamed whole.

``job_stop`` is pulsed at most once for a job, only while ``pkt_valid`` of
the cluster is low, and only while a packet of the job remains to be
offered after every take that the DMA has received. No take of the job
arrives in the cycle of ``job_stop`` or later. The DMA raises it in the
second cycle after the error, so that a take of the packet offered in the
cycle of the error has arrived and is counted before the decision.

The DMA shows the head of a taken packet no later than the second cycle
after the take and no later than the cycle after the previous packet's tail
was taken, and then one flit each cycle, so that the link carries
back-to-back packets. Counted from the choice, the head comes no later than
the third cycle after it. The scheduler loads a flit into its SCAN lane straight from the DMA
when its flit buffer is empty, so the head of a packet chosen 4 or more
cycles before a slot starts still takes that slot (Scheduler, section 7.2).

``pkt_valid`` of a job's ``SCAN_SETUP`` is offered from the cycle after
admission, because it needs no data. ``job_valid[c]`` is low in the cycle
after the DMA takes the cluster's end event, and the scheduler considers a
new job of the cluster only from that cycle on.
