=======================
hw_access host access
=======================

1. Design
=========

hw_access connects the two hosts of Haworth-PSN to the hub registers. A JTAG
host reaches them through an IEEE 1149.1 TAP that runs on ``tck_i``, and the
safety MCU reaches them through an APB4 slave that runs on ``clk_i``. Both
hosts feed one register file in the ``clk_i`` domain, which executes at most
one register access per cycle. The register file holds the hub's own
registers, the ownership lock and the interrupt status, and forwards every
other access to the scheduler, the pattern DMA or the allocator over a
one-cycle request and answer bus.

The only clock crossing is the TAP's fabric access. It uses a four-phase
request and acknowledge handshake through two-flop synchronizers, and the TAP
status sees the fabric reset through a third.

The unit is split into the modules listed below.

======================  =======  ==================================================
Module                  Clock    Contents
======================  =======  ==================================================
``hw_access``           both     Unit top, connections only
``hw_access_tap``       TCK      TAP controller, instruction register, data registers
``hw_access_cdc_tck``   TCK      Request register, request level, TAP status
``hw_access_cdc_clk``   clk_i    Request capture, stale request filter, answer level
``hw_access_apb``       clk_i    APB4 transfer capture, PREADY and PSLVERR
``hw_access_regs``      clk_i    Arbitration, decode, lock, hub registers, interrupts
``hw_access_pkg``       none     TAP codes, FABRIC register layout, host request types
======================  =======  ==================================================

2. Ports
========

The ports of hw_access are listed below. The parameters ``MeshX``, ``MeshY``,
``Srams`` and ``FuseRecords`` take the build's values and only set the
``BUILD`` register.

=================  ====  ==========================  ================================================
Port               Dir   Type                        Description
=================  ====  ==========================  ================================================
``clk_i``          in    logic                       Fabric clock, 360 MHz, also PCLK
``rst_ni``         in    logic                       Fabric reset, already synchronized to ``clk_i``
``test_mode_i``    in    logic                       Bypasses the TCK-side reset synchronizer
``tck_i``          in    logic                       JTAG clock, up to 50 MHz
``trst_ni``        in    logic                       JTAG reset, asynchronous
``tms_i``          in    logic                       JTAG mode select
``tdi_i``          in    logic                       JTAG data in
``tdo_o``          out   logic                       JTAG data out, changes on falling TCK
``tdo_oe_o``       out   logic                       TDO drive enable
``psel_i``         in    logic                       APB4 select
``penable_i``      in    logic                       APB4 enable
``pwrite_i``       in    logic                       APB4 write
``paddr_i``        in    logic [11:0]                APB4 byte address
``pwdata_i``       in    logic [31:0]                APB4 write data
``pstrb_i``        in    logic [3:0]                 APB4 byte strobes
``pprot_i``        in    logic [2:0]                 APB4 protection, ignored
``prdata_o``       out   logic [31:0]                APB4 read data
``pready_o``       out   logic                       APB4 ready
``pslverr_o``      out   logic                       APB4 error
``unit_req_o``     out   ``reg_req_t`` [3:0]         Register requests, indexed by ``hub_unit_e``
``unit_rsp_i``     in    ``reg_rsp_t`` [3:0]         Register answers, one cycle after the request
``lock_owner_o``   out   ``host_e``                  Current lock owner
``irq_event_i``    in    logic [7:0]                 Interrupt events, bit 0 a level
``irq_o``          out   logic                       Level interrupt, from a flop
=================  ====  ==========================  ================================================

Entry ``HUB_UNIT_ACCESS`` of ``unit_req_o`` is always zero and entry
``HUB_UNIT_ACCESS`` of ``unit_rsp_i`` is not used.

3. TAP
======

3.1 Controller and registers
----------------------------

The TAP controller has the sixteen states of IEEE 1149.1. Five rising TCK
edges with TMS high reach Test-Logic-Reset from any state. ``trst_ni`` resets
the controller asynchronously. Capture, shift and update take place on the
rising edge that leaves the Capture, Shift and Update states. ``tdo_o`` and
``tdo_oe_o`` are driven from flops clocked on the falling edge, so
``tdo_oe_o`` is high from the falling edge after Shift-DR or Shift-IR is
entered to the falling edge after it is left. Outside Shift-DR and Shift-IR
``tdo_o`` is low.

The instruction register is 4 bits wide. It captures 0b0001 and is set to
IDCODE by ``trst_ni`` and in Test-Logic-Reset. The data registers are listed
below. Every code other than IDCODE and FABRIC selects BYPASS.

=========  ==========  =====  ==============================================
Code       Name        Bits   Capture-DR value
=========  ==========  =====  ==============================================
0b0001     IDCODE      32     0x14850001
0b1000     FABRIC      44     ``{9'b0, status[2:0], rdata[31:0]}``
0b1111     BYPASS      1      0
=========  ==========  =====  ==============================================

3.2 FABRIC register
-------------------

The host shifts in ``{start, write, word_address[9:0], wdata[31:0]}``,
least significant bit first. At Update-DR with ``start`` high the access to
byte address ``{word_address, 2'b00}`` is launched. Update-DR with ``start``
low launches nothing, so a scan with ``start`` low only reads the status of
the last access.

Capture-DR loads the status and read data of the last access. The status
codes are listed below. The read data is zero for writes and for accesses
that did not end OK, and it is cleared by every launch.

=====  ===========  ===================================================================
Code   Status       Meaning
=====  ===========  ===================================================================
0      OK           Access executed
1      BUSY         Access in flight, or the last launch was ignored (section 3.3)
2      DENIED       Write refused by the lock, or lock operation not granted
3      ERROR        Unmapped address, or the unit answered with an error
4      ABORTED      Request cleared by a fabric reset, or launched while in fabric reset
=====  ===========  ===================================================================

With ``clk_i`` at 360 MHz and TCK at 50 MHz, the answer is in place at a
Capture-DR that is reached after at least four TCK cycles in Run-Test/Idle
following Update-DR. A host that comes sooner reads BUSY and scans again with
``start`` low.

3.3 Ignored launches
--------------------

A launch is ignored while the TCK side still has a handshake in progress,
that is while its request level is high or the answer level it sees is high.
An ignored launch sets the status to BUSY, and the status stays BUSY until
the next launch that is accepted. The access in flight still completes, but
its answer is not reported, because the host must not take it for the answer
of its second launch. A host that reads BUSY after waiting longer than the
answer time therefore launches its access again.

4. Clock crossing
=================

4.1 Handshake
-------------

The TCK side holds a request register (write, address, write data) and the
request level. The register is loaded from the FABRIC data register on every
rising TCK edge that leaves Exit1-DR or Exit2-DR while the level is low, and
a launch raises the level on the edge that leaves Update-DR, one edge later.
The register therefore never changes on an edge that can raise the level,
and it does not change while the level is high. The clock side synchronizes
the level with ``hw_sync``, copies the request register into ``clk_i`` flops
once the synchronized level is high, and hands the access to the register
file. When the answer returns, the clock side loads the answer (status and
read data) into flops and raises the answer level. The TCK side synchronizes
the answer level, takes the answer and drops the request level. The clock
side then drops the answer level, and the TCK side accepts no new launch
until it sees the answer level low.

4.2 Resets
----------

The TCK side has two reset domains. ``trst_ni`` resets the TAP controller,
the instruction register and the status register. The request register, the
request level and the answer synchronizer are reset by the fabric reset,
asserted asynchronously by ``rst_ni`` and released on the second rising TCK
edge after ``rst_ni`` rises, through ``hw_rst_sync`` clocked by ``tck_i``.
A flag in the ``trst_ni`` domain marks that the TAP owns the access in
flight. ``trst_ni`` clears it, so the answer to an access launched before a
TAP reset is discarded.

The fabric reset clears the request level and the answer synchronizer at any
point of the TCK period, so the ``trst_ni`` domain must not load several
flops from them. The flag is the only flop that samples them, once at a
launch and once as the answer arrives. The status and read data are loaded
one TCK cycle later from the registered answer, and the abort is taken from
the fabric reset level through ``hw_sync`` (``u_abort_sync``, reset by
``trst_ni``). While the flag is set, Capture-DR loads BUSY. The answer flops
of the clock side have no reset, because the TCK side may be taking the
answer as ``rst_ni`` falls. The bounds on the abort and on the first launch
after a fabric reset are given in the Interface Specification, section 9.3.

In test mode ``rst_ni`` reaches the request register and request level
without ``hw_rst_sync``, so a pulse can clear them between two TCK edges
without any edge sampling it. A mark flop (``reset_mark_q``) in the fabric
reset domain is set with the reset and feeds the abort synchronizer together
with the reset level. It is cleared on the first edge that finds the abort
seen, but not within two edges of the release, because the abort seen there
may still be that of an earlier reset. No launch raises the request while
the mark is set. Such a launch sets the flag, and the abort then reads it
back ABORTED. In functional mode the mark clears on the first edge after the
release, where the synchronized reset has already been seen, and it does not
change the timing.

``trst_ni`` clears the TAP controller and the FABRIC data register at any
point of the TCK period. At the launch edge the request level is the only
flop outside the ``trst_ni`` domain that samples them, and the request
register is not loaded on that edge, so a TAP reset that meets the launch
either raises the level with the whole command or leaves it low. Update-DR
clears ``start`` in the data register, so ``start`` is set only in the DR
column, and the state register passing through Update-DR as it clears from
an IR state launches nothing. A TAP reset that meets the load edge can leave
mixed fields in the request register, but the TAP is then in
Test-Logic-Reset, and the next launch loads the register again.

The outcome of each reset in each phase of an access is given below.

===============================  =================================================================
Case                             Outcome
===============================  =================================================================
``rst_ni`` before the clock      The request level is cleared asynchronously. The access is never
side takes the request           executed, reads BUSY until the TAP has seen the reset, and then
                                 reads back ABORTED.
``rst_ni`` after execution,      The answer is lost and the access reads back ABORTED. The fabric
before the TCK side has the      reset also returns every register the access wrote to its reset
answer                           value.
Launch while ``rst_ni`` is low,  Not accepted, reads back ABORTED.
or before the TAP has seen the
fabric reset end
``rst_ni`` pulse in test mode    The request does not rise, and the access reads back ABORTED.
between the load edge and the
launch edge
Request level high when the      Stale. Answered ABORTED without execution, and the answer level
clock side leaves reset          stays high until the request level falls.
``trst_ni`` at the Update-DR     The access is launched with its whole command or not at all.
edge                             Once launched, it is handled as in the next row.
``trst_ni`` while the request    The access is executed once with its original fields. The TCK
level is high                    side drops the request level when the answer arrives and discards
                                 the answer. The status reads OK after the reset.
Launch after ``trst_ni`` while   Ignored, status BUSY (section 3.3).
the old handshake is not done
Test-Logic-Reset through TMS     Sets the instruction register to IDCODE. The status and the
                                 access in flight are not affected.
===============================  =================================================================

The stale case cannot arise while both sides take the same ``rst_ni``,
because the TCK side clears the request level before the clock side leaves
reset. The filter is kept so that no request raised before a fabric reset
can be executed after it. Its branch is excluded from coverage for that
reason.

4.3 Timing constraints
----------------------

The request register and request level are launched by ``tck_i`` and the
answer and answer level by ``clk_i``. The paths from the request register to
its ``clk_i`` capture flops, and from the answer flops to the TCK status
register, need a maximum delay of one ``clk_i`` period and no hold check
against the other clock. They are safe because each field is stable for at
least two cycles of the capturing clock before it is used. The two levels
enter only ``hw_sync`` instances. ``rst_ni`` reaches ``hw_rst_sync`` in the
TCK domain as an asynchronous reset, and the fabric reset level of the TCK
side enters the TAP status only through ``u_abort_sync``.

5. APB slave
============

A transfer is taken in its setup phase and executed in the following cycle,
in which the access phase begins. PREADY is then raised for one cycle with
PRDATA and PSLVERR. The number of wait states is listed below.

================================================  ===========
Transfer                                          Wait states
================================================  ===========
Write without all four strobes                    0
Hub register, or refused or unmapped access       1
Access forwarded to a unit                        3
================================================  ===========

JTAG accesses never delay an APB access, so the counts above are exact.
PSLVERR is raised for an
unmapped address, a refused write, a lock operation that is not granted, an
error answer from a unit and a write without all four strobes. PRDATA is
zero for writes and for failed reads.

PREADY is low while ``rst_ni`` is asserted. A transfer whose access phase is
still open when the fabric reset ends is taken in the first cycle after the
reset and executed, so the master is never left waiting.

6. Register file
================

6.1 Arbitration and decode
--------------------------

Each host presents at most one access to the register file and holds it
until it is granted. When both hosts present one in the same cycle, the APB
access is executed in that cycle and the JTAG access in the next. An access
is decoded as follows, in this order:

1. An address in 0x500 to 0x5FF, or in 0x000 to 0x0FF but not one of the six
   hub registers, is unmapped and ends with ERROR.
2. A write to any address other than ``LOCK`` by a host that does not own
   the lock is refused with DENIED and changes nothing.
3. A hub register access is executed in the same cycle.
4. Any other access is sent to its unit.

Writes to ``ID`` and ``BUILD`` by the lock owner are ignored and end OK.
Address bits [1:0] are ignored, so an APB access is always to the word that
contains its byte address.

6.2 Unit requests
-----------------

An access sent to a unit is registered and appears on ``unit_req_o`` of that
unit for one cycle, the cycle after it is executed, with the host that made
it. The unit answers on ``unit_rsp_i`` in the next cycle. An answer with
``error`` set ends the access with ERROR. Reads are sent whatever the lock
owner, and writes only for the owner, so a unit never sees a refused write.

6.3 Lock
--------

The lock has three states, the values of ``host_e``. ``lock_owner_o`` is the
lock register itself, so a change is seen on it in the cycle after the
access that made it, before any later access is executed. The outcome of a
``LOCK`` write is given below. Every case not listed is not granted, changes
nothing and ends with DENIED.

==============  =========  ==========  ===================  ===================
Operation       Host       Owner       Key                  New owner
==============  =========  ==========  ===================  ===================
CLAIM (1)       any        none        ignored              writing host
RELEASE (2)     any        that host   ignored              none
BREAK (3)       APB        JTAG        0xB4EA               APB
==============  =========  ==========  ===================  ===================

A claim by the host that already owns the lock is not granted, because the
lock is not free. A break of a free lock or of an APB lock is not granted. A
granted break sets interrupt status bit 2. Bits [15:2] of the written value
are ignored. A fabric reset frees the lock.

6.4 Interrupts
--------------

``IRQ_STATUS`` bit 0 is a registered copy of ``irq_event_i[0]`` and ignores
writes. Every other bit is set by a one-cycle pulse on its ``irq_event_i``
bit and cleared by writing one to it. A set and a clear in the same cycle
leave the bit set, so no event is lost. Bit 2 is also set by a granted
break. ``irq_o`` is a flop loaded with the OR of the next status and enable
values, so it changes in the same cycle as ``IRQ_STATUS`` and
``IRQ_ENABLE``.

7. Assertions
=============

Every module carries concurrent assertions. Their subjects are listed below.

======================  ==============================================================
Module                  Checked
======================  ==============================================================
``hw_access_tap``       Five TMS ones reach Test-Logic-Reset, IDCODE after reset,
                        launches only in Update-DR and after a load of the same
                        command, ``start`` set only in the DR column
``hw_access_cdc_tck``   Request rises only with the answer low and falls only after
                        it or where the reset mark rises, request low while the
                        mark is set, fields loaded before the request rises and
                        equal to the launched command, fields stable while the
                        request is high, no launch while busy, ABORTED after a seen
                        fabric reset, no abort seen while the request is high,
                        result from the answer and held until the next launch
``hw_access_cdc_clk``   Answer rises only with the request high and falls only after
                        it, answer stable while high, request data stable while the
                        access is issued, register file handshake
``hw_access_apb``       APB4 setup and access order, transfer stable until PREADY,
                        PREADY only in the access phase, one transfer at a time
``hw_access_regs``      One access a cycle, owner always valid, JTAG never follows an
                        APB owner, owner changes only by a granted lock write, break
                        only by APB, unit writes only from the owner, one answer per
                        access, ``irq_o`` from the enabled status
``hw_access``           PREADY low in reset, owner and interrupt known
======================  ==============================================================

The handshake assertions of ``hw_access_cdc_tck`` are disabled while
``rst_ni`` or the TCK side's fabric reset is low, and the status assertions
only while ``trst_ni`` is low. A two-state start with ``rst_ni`` low from
time zero has no falling edge, so the synchronizer keeps its random start
until the first TCK edge, and the fabric reset alone could read released
inside the power-up reset.

In test mode a fabric reset pulse can fall and rise between two TCK edges
(section 4.2). No edge finds the handshake assertions disabled, and the
first edge after the pulse compares with values sampled before it. A
request cleared by such a pulse therefore falls without its answer, and the
fall is accepted only at the edge where ``reset_mark_q`` rises. The other
assertions that look back hold across the pulse, because the pulse also
clears the answer synchronizer and the mark holds the request low.

8. Verification status
======================

The unit passes lint with both builds' parameters and has no testbench of
its own. A private smoke test was run in both simulators. It read IDCODE,
walked BYPASS and FABRIC, ran APB and JTAG accesses to hub registers and to a
unit model, exercised lock claim, release, break with a wrong and a right
key, interrupts, a fabric reset during a JTAG access, a TAP reset during a
JTAG write, ignored launches with ``clk_i`` slowed, and both hosts claiming
the lock across a sweep of offsets that included one same-cycle claim. It
also passed from a random two-state start. The unit is verified by the
top-level tests. The TAP status through a fabric reset and the request
through a TAP reset at any edge are also covered by bounded proofs
(Verification Plan, section 5.6). Synthesis and timing of the
unit alone have not been run.
