=================
Mailbox Protocol
=================

1. Design
=========

The mailbox carries spare requests from the local repair cache (LRC) of each
cluster to the central allocator, and the allocator's answers and boot records
back. Requests travel on the REQ virtual network and everything the allocator
sends travels on the RSP virtual network. Every message is one single-flit
packet.

Each LRC has at most one request outstanding. The request carries an 8-bit
sequence number in the packet tag. The allocator keeps, per cluster, the last
sequence number it processed and the answer it gave, so a request that is sent
again is answered again without a second allocation. The LRC accepts only the
answer that matches its outstanding request. An LRC that gets no answer sends
the same request again after a programmable timeout, up to a programmable
limit. The request is therefore idempotent, and every request is answered
exactly once as seen by its LRC, however often it is sent.

The allocator grants a record from the cluster's reserved quota while the
cluster owns fewer records than its quota, and otherwise from a shared pool
under a per-cluster cap. Pool grants never take a record that backs another
cluster's unused quota, so a cluster inside its quota is never refused.

At boot the allocator sends every cluster the records it owns, followed by an
end-of-boot marker that carries the number of records sent.

The protocol and the allocator's request pipeline are model-checked
(section 10).

2. Messages
===========

2.1 Framing
-----------

Every mailbox message is a single-flit packet (flit type head-tail) on its
virtual network. The 64-bit head payload is laid out as shown in the table
below.

========  ===========  =====================================================
Bits      Field        Use in the mailbox
========  ===========  =====================================================
[63:58]   destination  endpoint {x[1:0], y[1:0], port[1:0]}
[57:52]   source       endpoint, same layout
[51:47]   type         message type (section 2.2)
[46:43]   length       packet length in flits, 1
[42:35]   tag          sequence number (SPARE_*), zero (BOOT_*)
[34:32]   lookahead    reserved, zero
[31:0]    fields       message fields (section 2.3)
========  ===========  =====================================================

Port 0 of an endpoint is the cluster's network interface, port 1 the
controller and port 2 the allocator. The allocator is endpoint (0,0) port 2.
Cluster c sits at x = c mod W and y = c div W, where W is the mesh width
(2 in the small build, 4 in the large one).

2.2 Message types
-----------------

The mailbox uses the five message types in the following table. Codes 5'h15
to 5'h17 are reserved for the mailbox and are not sent.

=======  ============  =========  ======================================
Code     Name          Network    Meaning
=======  ============  =========  ======================================
5'h10    SPARE_REQ     REQ        LRC asks for a spare record
5'h11    SPARE_GRANT   RSP        record granted for the request
5'h12    SPARE_REFUSE  RSP        request refused, with a reason
5'h13    BOOT_RECORD   RSP        one fuse record owned by the cluster
5'h14    BOOT_END      RSP        end of boot, with the record count
=======  ============  =========  ======================================

2.3 Message fields
------------------

A repair is named by an 18-bit repair field, which every mailbox message
carries at the same place. Its layout is given in the next table.

=======  =========  ========================================================
Bits     Field      Meaning
=======  =========  ========================================================
[17:12]  sram       SRAM index within the cluster
[11]     kind       0 row, 1 column
[10]     spare      spare index within the SRAM (0 or 1)
[9:0]    address    row address, or physical column in [7:0] with [9:8] zero
=======  =========  ========================================================

The message fields of the five messages are laid out as follows. Reserved
bits are sent as zero and ignored on receipt.

=============  =======  =========  ==========================================
Message        Bits     Field      Meaning
=============  =======  =========  ==========================================
SPARE_REQ      [31:22]  reserved
               [21:18]  cluster    requesting cluster
               [17:0]   repair     repair asked for
SPARE_GRANT    [31:29]  reserved
               [28:22]  record     index of the granted record
               [21:18]  cluster    owner written into the record
               [17:0]   repair     repair of the request
SPARE_REFUSE   [31:25]  reserved
               [24:22]  reason     refusal reason (section 4.4)
               [21:18]  cluster    requesting cluster
               [17:0]   repair     repair of the request
BOOT_RECORD    [31:29]  reserved
               [28:22]  record     record index
               [21:18]  cluster    owner of the record
               [17:0]   repair     repair held in the record
BOOT_END       [31:29]  reserved
               [28:22]  count      number of BOOT_RECORD sent to the cluster
               [21:18]  cluster    cluster addressed
               [17:0]   reserved
=============  =======  =========  ==========================================

The repair field of an answer is copied from the request that it answers. It
serves tracing and the reference model, and the LRC does not check it.

2.4 Fuse record
---------------

A fuse record has 32 bits, 26 data bits and a 6-bit SEC-DED check field over
them. The valid marker is stored three times. A blank record (all zero) is
free. The programming order and the boot read's treatment of the marker are
given in the interface specification (Fuse records). The record layout is
given in the next table.

=======  ========  ================================================
Bits     Field     Meaning
=======  ========  ================================================
[31:26]  check     SEC-DED check bits over [25:0]
[25]     reserved  zero
[24:22]  valid     3'b111 when programmed
[21:18]  owner     owner cluster
[17:0]   repair    repair field as in section 2.3
=======  ========  ================================================

The allocator holds 32 records in the small build and 128 in the large one. A
record that the boot read marks lost, a record whose check field shows an
uncorrectable error and a record whose owner is not a cluster of the build are
lost. A lost record is neither free nor owned, and it is never sent or
granted.

2.5 Receipt of malformed messages
---------------------------------

The allocator drops a packet on its REQ input whose type is not SPARE_REQ,
whose length is not 1, or whose cluster field does not match its source
endpoint, and sets its protocol-error flag. The LRC drops a BOOT_RECORD or
BOOT_END that arrives after its boot has finished, and any other type it does
not know, and sets its protocol-error flag. Neither case occurs in a correct
system.

3. Requests and answers
=======================

3.1 Sequence numbers
--------------------

Each LRC numbers its requests 8'h00, 8'h01 and so on, modulo 256, starting at
8'h00 after reset. The number is sent in the tag and is incremented when the
LRC accepts an answer. A request sent again carries the same number and the
same repair. A number is never reused for a different repair while it may
still be in the allocator's table.

Numbers are compared modulo 256. The comparison is sound as long as no copy of
a request is still in the mesh when its cluster sends the request numbered 255
later. This holds because the REQ and RSP networks always drain, all of a
cluster's requests follow one XY route, every waiting VC is served by the
round-robin arbiters within a bounded number of grants, and the 255 later
requests need 255 complete round trips.

3.2 Allocator state per cluster
-------------------------------

The allocator keeps the following state for each cluster.

============  ======  ===========  =========================================
Field         Width   Reset        Meaning
============  ======  ===========  =========================================
last_tag      8       8'hFF        number of the last request processed
answer_valid  1       0            an answer to last_tag is stored
answer_grant  1       0            the stored answer is a grant
answer_value  7       0            record index, or refusal reason
owned         5       from boot    records owned by the cluster
quota         5       0            reserved quota (section 4.3)
============  ======  ===========  =========================================

A SPARE_REQ with tag t from cluster c is classified and handled as shown in
the next table.

=================================  =========  ==============================
Condition                          Class      Action
=================================  =========  ==============================
t = last_tag + 1 (mod 256)         new        grant or refuse (section 4),
                                              store t and the answer, send
                                              the answer
t = last_tag and answer_valid      duplicate  send the stored answer again,
                                              change nothing
any other t                        stale      drop, change nothing
=================================  =========  ==============================

A duplicate allocates nothing and never changes the accounting. The stale
class includes t = last_tag without a stored answer, which only a fabric
reset leaves behind.

3.3 Acceptance at the LRC
-------------------------

The LRC accepts a SPARE_GRANT or SPARE_REFUSE only while it has a request
outstanding and only if the tag equals the number of that request. It drops
every other grant or refusal without an error, because late copies of earlier
answers are normal. On accepting a grant the LRC enters the repair in the
entry that it set aside when it sent the request and reloads the repair
chain. On accepting a refusal it frees that entry and reports the SRAM as not
repaired to the hub. With the soft-repair enable set, the entry already holds
the repair and the chain already carries it when the request is sent. A grant
then only marks the entry as backed by a record, and a refusal leaves the
repair in place until reset and reports it. In every case the request is no
longer outstanding and the sequence number is incremented.

The LRC sets an entry aside before it sends a request, and the allocator never
lets a cluster own more than 28 records (section 4.2), so a grant always finds
an entry, and at least 4 of the 32 entries are left for soft repairs that no
record backs.

3.4 Retry and retry limit
-------------------------

The LRC starts its retry timer when the request is handed to the network
interface. When the timer reaches RETRY_TIMEOUT cycles and no answer has been
accepted, the LRC sends the same packet again, counts the retry and restarts
the timer. If an answer is accepted in the cycle in which the timer expires,
the answer is taken and nothing is sent.

When the timer expires after RETRY_LIMIT retries, the LRC sets its retry-limit
status bit, sends an error report to the hub on CTRL and stops the timer. The
request stays outstanding. A matching answer that arrives later is still
accepted as in section 3.3, and the status bit stays set until the host
clears it. No new request is sent while the request is outstanding. The
host's LRC restart command clears the retry count and sends the request again
at once. RETRY_LIMIT = 0 disables retry.

The LRC never abandons an outstanding request. Moving on to a new number
after a timeout would leave the allocator's last_tag behind and every later
request stale. Reusing the number for a new repair would let the stored
answer of the old request be taken as the answer to the new one.

A timeout shorter than the round trip only causes duplicate requests, which
the allocator answers again without allocating, so correctness does not depend
on the timeout value.

3.5 Requests made
-----------------

The LRC makes a spare request only for a repair chosen by a completed MBIST
run and analysis of one SRAM during which the cluster's power stayed good. The
synchronized pwr_ok must have been high in every cycle from the start of the
MBIST run until the analysis result is handed to the LRC, and the result is
held for 3 cycles after the analysis completes (the 2-cycle synchronizer and
one cycle of margin) before it is handed over, so a fall of pwr_ok_i near the
end of the run is seen first. A result that does not meet this is discarded.

A fence clears every analysis that has not yet been handed to the LRC, so an
aborted test causes no repair. A request that the LRC has already sent is not
affected by a fence, because REQ and RSP traffic and the LRC are never fenced.

The repairs chosen for one SRAM are requested one at a time in the order row
spare 0, row spare 1, column spare 0, column spare 1, and the LRC takes no new
analysis result until the last of them is answered.

4. Allocation
=============

4.1 Grant rule
--------------

For a new request from cluster c the allocator decides from owned(c),
quota(c), its shared cap cap(c), the number of free records and the sum of every
cluster's unused quota, where the unused quota of a cluster is
max(0, quota - owned). The shared use of a cluster is max(0, owned - quota).
It is not stored. The decision is made in the order of the next table, and
the first row that applies gives the answer.

===  ==========================================  =================================
#    Condition                                   Answer
===  ==========================================  =================================
1    owned(c) < quota(c)                         grant from the reservation
2    owned(c) >= 28                              refuse, CEILING
3    owned(c) >= quota(c) + cap(c)               refuse, CAP
4    free records <= total unused quota          refuse, POOL
5    otherwise                                   grant from the shared pool
===  ==========================================  =================================

Every grant takes the lowest free record that the find-first over the free
bitmap returns. A grant that finds no free record is turned into a refusal
with reason NO_RECORD and sets the reservation-broken error. A grant clears
the record's bit in the free bitmap, increments owned(c) and writes the
record's owner and repair into the shadow copy, from which it is programmed
into the fuse macro behind the answer, at once or at the next fuse commit
(Interface Specification, section 12.3).

The rule keeps free records >= total unused quota at all times, so the
reservation is always backed and row 1 always finds a free record. If a
record is lost after boot and the free records drop below the unused quota,
the allocator sets the reservation-broken error. Row 4 then refuses every
pool grant.

4.2 Ceiling
-----------

No cluster owns more than 28 records, its 32 LRC entries less 4 kept for soft
repairs. A quota is at most 28, so row 2 of the grant rule never refuses a
cluster inside its quota.

4.3 Settings
------------

The quotas and the shared caps, one of each per cluster, are written by the host and take effect with a
commit. A commit is accepted only after the boot distribution has ended, and only
if every quota is at most 28 and the sum over all clusters of
max(quota, owned) is at most the usable records (all records less the lost
ones). Otherwise it is rejected, the previous setting stays and the reject
status bit is set. The commit waits until the request pipeline is empty and
holds new requests out of it for the cycles it takes to check and apply the
setting, so every request is decided entirely under one setting.

The settings reset to zero quotas and zero caps, so every request is refused
with reason CAP until the host commits a setting.

4.4 Refusal reasons
-------------------

The reason field of SPARE_REFUSE takes the values in the next table. Codes 4
to 7 are not used.

====  =========  ===================================================
Code  Name       Meaning
====  =========  ===================================================
0     CEILING    the cluster owns 28 records
1     CAP        the cluster's shared use is at the cap
2     POOL       no free record is left beyond the unused quotas
3     NO_RECORD  no free record found, reservation-broken error
====  =========  ===================================================

5. Boot distribution
====================

After the boot read has corrected, checked and counted every record, the
allocator sends one BOOT_RECORD for every record that is owned, in record
order, to its owner. It then sends one BOOT_END to every cluster, in cluster
order and including clusters that own no record. The count in BOOT_END is the
number of BOOT_RECORD sent to that cluster. The allocator takes no request
into its pipeline until the last BOOT_END has been queued.

The LRC loads each BOOT_RECORD into an entry as it arrives. Its boot is
finished when it has received BOOT_END and exactly the number of BOOT_RECORD
that the marker gives. Records and marker may arrive in any order, because
each hop may carry them on either VC of the RSP network, so the marker can
overtake the records sent before it. The LRC sends no spare request before its
boot is finished, and then loads the repair chain.

6. Allocator pipeline
=====================

6.1 Stages
----------

Requests are taken from the hub network interface's inbound REQ queue, at
most one per cycle, into a three-stage pipeline. Requests from different
clusters follow each other in consecutive cycles. The stages are listed in
the next table.

=====  ==========  =========================================================
Stage  Name        Work
=====  ==========  =========================================================
S1     classify    check the message, read the cluster's state (section 3.2)
                   and the cap, classify new, duplicate or stale, drop stale
                   and malformed requests, and evaluate rows 1 to 3 of the
                   grant rule
S2     allocate    for a new request, find-first over the free bitmap,
                   evaluate row 4 from the free count and the total unused
                   quota, decide, and update the free bitmap, free count and
                   total unused quota as the request leaves S2
S3     commit      write the cluster's state (last_tag, answer, owned),
                   write the record shadow and mark the record for fuse
                   programming, and put the answer into the outbound RSP
                   queue
=====  ==========  =========================================================

A duplicate passes S2 and S3 without touching the accounting, and S3 sends
the stored answer read in S1. A request may wait in S2 while S3 is held. Its
decision is made in the cycle in which it leaves S2, and because only S2
writes the free bitmap and the pool counters, waiting does not change it.
Fuse programming works from the marked records behind the pipeline and never
holds it.

6.2 Stalls and forwarding
-------------------------

The pipeline has exactly the stalls listed below.

1. A request is held in S1 while S2 or S3 holds a request from the same
   cluster. S1 reads the cluster's state, which S3 writes, so without this
   stall a duplicate that follows its original closely would be classified
   against the old last_tag and allocated twice (section 10.2).
2. S3 is held while the outbound RSP queue is full, judged from the queue's
   count at the start of the cycle, so a packet leaving the queue in the same
   cycle does not let S3 move. S2 and S1 are held behind S3 when the stage
   ahead of them is occupied and not moving, and no request is taken while
   S1 is held.
3. A settings commit holds new requests out of S1 until S1 to S3 are empty,
   then applies the setting (section 4.3).

The pipeline has no forwarding path. The free bitmap, the free count and the
total unused quota are read and written in S2 only, so a request in S2 sees
the effect of the request ahead of it. Per-cluster state is covered by stall
1, which costs no throughput because one cluster has only one request
outstanding, so two requests of one cluster in the pipeline are always a
request and its duplicate or stale copy.

7. Meeting points
=================

The next table gives the outcome wherever two events meet on one resource.

====================================  ======================================
Case                                  Outcome
====================================  ======================================
Two clusters ask for the last pool    The first to leave S2 is granted. The
record in consecutive cycles          second sees the updated free count in
                                      S2 and is refused with POOL, unless it
                                      is inside its quota, in which case it
                                      is granted from its reservation.
                                      Which is first is the order of
                                      arrival at the allocator, which the
                                      mesh leaves free.
A duplicate arrives while its         It waits in S1 until the original has
original is in S2 or S3               left S3, then is answered with the
                                      stored answer.
A retry crosses its own late answer   Both answers reach the LRC. The first
                                      to arrive is accepted and the other
                                      is dropped, and the two are identical.
An answer and the retry timer         The answer is accepted and no retry
expire in one cycle                   is sent.
A settings commit and a request       The order is free. A request in the
                                      pipeline is decided under the old
                                      setting and a request after the
                                      commit under the new one.
BOOT_END overtakes a BOOT_RECORD      The LRC finishes boot only when it
                                      has the count of records.
A request arrives during boot         It waits in the inbound queue until
distribution                          the last BOOT_END is queued.
Two answers for one LRC are in the    Order is free. The LRC accepts only
RSP network                           the one whose tag matches.
====================================  ======================================

8. Reset
========

rst_ni resets the allocator, every LRC, the routers and the network
interfaces together, and the mailbox has no reset of its own. Every packet in
flight is lost. Every outstanding request ends without an answer, and the LRC
discards any analysis result not yet requested, so the repair is found again
by the next test. After reset the allocator's state per cluster is as in
section 3.2, every LRC starts at sequence number 8'h00, and the boot read and
boot distribution run again. A record whose programming had not finished at
the reset is read at boot as free, owned or lost according to its fuse
contents, and the accounting follows the read. A TAP reset does not affect
the mailbox.

9. Settings and status
======================

The mailbox settings and status bits are listed in the next table. Their
register addresses are given in the register map of the interface
specification.

================  ======  =====  ========  ======================================
Name              Unit    Bits   Reset     Meaning
================  ======  =====  ========  ======================================
QUOTA[c]          alloc   5      0         reserved quota of cluster c, 0 to 28
CAP[c]            alloc   5      0         shared-pool cap of cluster c
SETTINGS_COMMIT   alloc   1      0         write 1 to check and apply
SETTINGS_REJECT   alloc   1      0         last commit rejected, sticky
RESERVE_BROKEN    alloc   1      0         free records below unused quota
PROTOCOL_ERROR    alloc   1      0         malformed REQ packet dropped
STALE_COUNT       alloc   8      0         stale requests dropped, saturating
RETRY_TIMEOUT     LRC     16     1,024     cycles before a request is resent
RETRY_LIMIT       LRC     4      3         resends before the retry-limit error
RETRY_LIMIT_HIT   LRC     1      0         retry limit reached, sticky
PROTOCOL_ERROR    LRC     1      0         unexpected RSP message dropped
================  ======  =====  ========  ======================================

10. Model checking results
==========================

10.1 Models
-----------

The protocol is checked by two Murphi models in model/, run with the rumur
model checker by make model. Both models report an error for any assertion
or invariant that fails, for a state with no rule enabled (deadlock), and for
a state from which no state with every request answered can be reached.
Every cover statement listed below must be reached, or the run fails.

The message model (mailbox_msg) has four clusters, the allocator with its
per-cluster table and accounting, and a REQ and an RSP network per cluster.
Any packet may overtake any other on the same network, which covers the two
VCs of a virtual network and the VC choice at each hop. The network never
loses a packet. The retry timer may expire at any time, which covers every
timeout value, and a message that the receiving state does not expect is an
error. Three start configurations are checked.

==============  ===========================================================
Configuration   Contents
==============  ===========================================================
0               Cluster 0 owns 2 records and cluster 1 owns 1 from the
                fuses, one record is lost, every quota is 1, the cap is 1.
                Cluster 0 is over its quota at boot.
1               No record owned, one lost, quotas 1, 1, 2 and 2, cap 1.
                The quotas hold every usable record, so the shared pool is
                exhausted from the start while every cluster has quota left.
2               Cluster 0 owns 2 records, one lost, quotas 2, 0, 1 and 1,
                cap 2. Clusters 0 and 1 race for the two pool records and
                cluster 0 can reach the ceiling.
==============  ===========================================================

In every configuration the host commits, once and at any time after boot, a
setting that raises the quota of cluster 3 to 2. It is accepted or rejected
by the rule of section 4.3 depending on what was granted before it.

The pipeline model (alloc_pipe) has the three stages of section 6 clocked
together, the per-cluster table read in S1 and written in S3, the free bitmap
and pool counters read and written in S2, a two-entry outbound RSP queue, the
stalls of section 6.2 and no forwarding. In each cycle at most one REQ packet
of any cluster may arrive at S1, and the RSP queue may or may not drain. The
caches send and retry as in the message model.

The properties checked in both models are listed in the next table.

======================================  =====================================
Property                                Checked as
======================================  =====================================
Record owned by at most one cluster     invariant over the caches' entries
                                        and the allocator's owner field
Every request answered exactly once     the cache accepts one answer per
                                        request, asserts that the answer is
                                        for that request's repair, and the
                                        records owned equal the records in
                                        the cache (message model in every
                                        state after boot, pipeline model when
                                        idle)
No cluster refused inside its quota     assertion at every refusal
Reservation backed                      invariant: free records at least the
                                        total unused quota
Accounting                              owned, free count and unused-quota
                                        total match the records
No deadlock or livelock                 deadlock check, and every request
                                        answered is reachable from every state
======================================  =====================================

The runs reach the scenarios in the next table, each as a cover statement.

=====================================================  ==========
Scenario                                               Model
=====================================================  ==========
A retry crosses its own late answer (two answers to    message
one request in flight)
An answer and a retry of the same request in flight    message
The shared pool exhausted while every cluster has      message
quota left, after a grant
Refusals with reasons POOL, CAP and CEILING            message
BOOT_END overtakes a BOOT_RECORD                       message
A request waits while boot markers are sent            message
A settings commit accepted, and one rejected           message
A duplicate held in S1 behind its original             pipeline
New requests of two clusters in consecutive stages     pipeline
Two clusters race for the last pool record             pipeline
S3 held by a full RSP queue                            pipeline
A duplicate answered from the stored answer            pipeline
=====================================================  ==========

10.2 Results
------------

The results of make model are given in the next table, with rumur
v2025.02.02 and the verifiers built with cc -O2 -mcx16. The times are the
shortest and longest wall-clock times of four runs on an 8-core machine that
was also running other jobs, so they vary with load.

============  =============================  ==========  ============  =========
Model         Size                           States      Time          Result
============  =============================  ==========  ============  =========
mailbox_msg   4 clusters, 7 records, 3       1,160,382   61 to 156 s   no error
              configurations
alloc_pipe    3 clusters, 3 records, RSP     394,179     14 to 31 s    no error
              queue of 2
============  =============================  ==========  ============  =========

With one rule of this specification replaced by a simpler one, the checker
finds the counterexample shown in the next table. The specification keeps the
rule that removes it. Each simpler rule stays in its model behind a switch,
and make counterexamples (in model/) runs every switch and fails unless the
checker reports the counterexample again.

===  ====================  ======================================  =======================
#    Switch                Counterexample                          Rule taken
===  ====================  ======================================  =======================
1    COUNT_BOOT_RECORDS    Cluster 0 takes BOOT_END before its     The LRC finishes boot
                           two BOOT_RECORDs and finishes boot, so  only with the count of
                           its owned records arrive after the      records (section 5).
                           repair chain was loaded and are
                           missed.
2    MATCH_TAG             Cluster 0's request and its retry are   The LRC accepts only
                           both answered. The LRC takes the first  the answer whose tag
                           grant, sends its next request and then  matches its outstanding
                           takes the late second grant as the      request (section 3.3).
                           answer to the new request.
3    STORE_ANSWER          A request and its retry are both        The allocator stores
                           processed as new, so one request is     the last answer and
                           granted two records and one is never    sends it again for the
                           used.                                   last number without
                                                                   allocating
                                                                   (section 3.2).
4    POOL_KEEPS_RESERVE    With pool grants allowed while any      A pool grant requires
                           record is free, and after a commit      free records above the
                           raised the quota of cluster 3, cluster  total unused quota
                           1 takes a pool record that backed the   (section 4.1).
                           unused quota of clusters 2 and 3, and
                           one of them would be refused inside
                           its quota.
5    STALL_SAME_CLUSTER    Cluster 0's request and its retry       S1 holds a request
                           reach S1 in consecutive cycles. The     while S2 or S3 holds
                           retry reads last_tag before S3 of the   one of the same
                           original writes it, is classified new   cluster (section 6.2).
                           and takes a second reserved record.
===  ====================  ======================================  =======================

10.3 What the models leave out
------------------------------

A first run of the message model with two requests and a retry in every
cluster had not finished after 10 minutes and 13 million states, so the model
was cut down. It leaves out the following, which are covered by the rules
stated above and by the tests of section 11.

* Clusters 2 and 3 make one request each without retry. Clusters 0 and 1 make
  two requests with one retry each.
* Sequence numbers are modulo 4 and each cluster makes at most two requests,
  so the wrap from the reset value to the first number is checked but
  aliasing of an old copy is not. It is excluded by the lifetime argument of
  section 3.1.
* Fabric reset, the host's LRC restart command, lost records after boot, fuse
  programming and malformed messages are not modelled. The model's LRC stops
  retrying at the limit and goes on waiting, as section 3.4 requires.
* Both models give every cluster the same shared-pool cap. The allocator
  keeps a cap per cluster, which changes only the operand of row 3 of the
  grant rule, and the allocator tests cover different caps.
* The settings commit is one atomic step in the message model and is absent
  from the pipeline model, because the commit runs only while the pipeline is
  empty.
* The pipeline model has three clusters. A run with four had not finished
  after 5 minutes and 15 million states. Its RSP queue has two entries, and
  it delivers answers to the caches in queue order and has no boot
  distribution. Reordering on RSP and the boot are checked in the message
  model.

10.4 Decisions
--------------

The rules in the next table were not given by the architecture and were
decided while writing and checking this section.

===  ===========================================================================
#    Decision
===  ===========================================================================
1    After reset the allocator's last_tag is 8'hFF with no stored answer, and
     the LRC's first request is 8'h00, so the first request already crosses
     the wrap of the comparison.
2    The stored answer is 8 bits and a valid bit per cluster (grant or
     refusal, and record index or reason). The repair field of a repeated
     answer is copied from the duplicate request.
3    Shared use is computed as owned minus quota when positive and is not
     stored. It stays right when a setting changes the quota.
4    The grant rule is evaluated in the order reservation, ceiling, cap, pool.
5    At the retry limit the LRC reports an error, stops the timer and keeps
     the request outstanding. It never abandons a request or reuses a number.
6    An answer accepted in the cycle in which the retry timer expires wins, and
     nothing is sent.
7    The settings reset to zero quota and zero cap. A commit waits for the
     pipeline to empty and holds requests out while it is checked.
8    Boot records go in record order, then the markers in cluster order, and
     the pipeline takes no request until the last marker is queued.
9    The free bitmap and pool counters are read and written in S2 only, so the
     pipeline needs no forwarding. Per-cluster state is protected by a stall
     in S1 that costs no throughput.
10   The allocator takes the cluster from the source endpoint and drops a
     request whose cluster field disagrees.
11   The repairs of one SRAM are requested one at a time, and an analysis
     result is handed to the LRC only 3 cycles after completion with pwr_ok
     high throughout.
12   A fabric reset ends every outstanding request without an answer, and the
     repair is found again by the next test.
13   Malformed or unexpected mailbox messages are dropped and set a
     protocol-error flag.
===  ===========================================================================

11. Tests required of the allocator and cache
=============================================

The allocator and LRC RTL must pass the tests in the next table. Tests 1 to 5
repeat the counterexamples of section 10.2. Expected values come from the
reference model's accounting.

===  ==============================  ==============================  ==============================
#    Case                            Stimulus                        Expected outcome
===  ==============================  ==============================  ==============================
1    BOOT_END overtakes its          LRC alone: send BOOT_END with   Boot finishes only after the
     records                         count 2, then the two           second record, and the chain
                                     BOOT_RECORDs                    holds both repairs
2    Late duplicate answer after     LRC alone: request n, answer    The late answer n is dropped,
     the next request                n twice with a delay, request   and request n+1 stays
                                     n+1 sent in between             outstanding until its own
                                                                     answer
3    Retry processed twice           Allocator: SPARE_REQ n, then    One grant, both answers
                                     the same packet again after     identical, owned up by one,
                                     the answer                      one fuse record marked
4    Pool grant against reserved     Allocator: free records equal   The over-quota request is
     records                         the unused quota, a request     refused with POOL, and later
                                     from a cluster at its quota,    requests inside quota are
                                     then requests inside quota      all granted
5    Duplicate close behind its      Allocator: SPARE_REQ n and      The second waits in S1, one
     original                        its copy in consecutive         record is granted and the
                                     cycles                          answer is sent twice
6    Retry crosses its own late      Top level: timeout shorter      The LRC applies one grant,
     grant                           than the answer latency         drops the other, and the
                                                                     allocator granted one record
7    Shared pool exhausted while     Quotas summing to the usable    Every request inside quota is
     every cluster has quota left    records, requests from all      granted, and any beyond it is
                                     clusters back to back           refused with POOL
8    Two clusters race for the last  Allocator: two over-quota       The first in arrival order is
     pool record                     requests in consecutive cycles  granted, the second refused
                                     with one pool record left       with POOL
9    RSP back-pressure               Allocator: RSP output stalled   No request is lost or taken
                                     with requests streaming in      twice, and answers resume in
                                                                     order of arrival
10   Ceiling and cap                 Requests from a cluster with    Refused with CAP when owned
                                     quota plus cap below 28, and    reaches quota plus cap, and
                                     from one with quota 28          with CEILING at 28
11   Settings with over-quota        Boot with a cluster owning      A commit that breaks the sum
     owners and a lost record        more than its new quota and a   rule is rejected and the old
                                     lost record, then commits       setting stays, a valid one is
                                                                     accepted
12   Retry limit                     LRC alone: no answer for        Error reported after the
                                     RETRY_LIMIT + 1 timeouts, then  limit, no further resend, the
                                     the answer                      late answer is accepted
13   Fabric reset mid-request        rst_ni with a request in S2     Both sides restart at 8'h00
                                     and one in the mesh             and 8'hFF, boot runs again,
                                                                     and accounting follows the
                                                                     fuses
14   pwr_ok falls at the end of      pwr_ok_i low for two cycles     No spare request is sent
     MBIST                           from the last cycle of the
                                     analysis
15   Fence with analysis running     Fence during MBIST of a         No spare request is sent, and
                                     failing SRAM                    a request sent before the
                                                                     fence is still answered
16   All clusters request back to    Every cluster sends a request   Every request answered within
     back                            in the same cycle               400 cycles
===  ==============================  ==============================  ==============================
