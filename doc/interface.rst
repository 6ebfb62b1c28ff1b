..
   ===========================================================================
   interface.rst
   Ports, registers, memory formats and decoding rules
   ===========================================================================

###########################
Shumen-SCL Interface Manual
###########################

1. Description
==============

Shumen-SCL decodes 5G NR polar codes of PDCCH and PBCH with CRC-aided
successive-cancellation list decoding and encodes UCI with the polar code of the
uplink. Software places descriptors in rings in shared memory and writes a
producer index over the AXI4-Lite slave. The block reads descriptors, candidate
tables, LLRs and UCI payloads over its AXI4 master, writes hit records, PBCH
results, coded bits and completion records back to memory, and raises one level
interrupt.

Two builds are made from one configuration parameter (``CFG``). Both accept the
same descriptors and give the same results. They differ in throughput only.

The builds are listed in the table below.

============================= ============= =============
Parameter                     Large build   Small build
============================= ============= =============
Decode engines                2             1
f/g elements per path         32            8
Paths per engine              8             8
List size per job             1, 2, 4, 8    1, 2, 4, 8
Decode N                      64 to 512     64 to 512
Encode N                      32 to 1,024   32 to 1,024
E                             1 to 8,192    1 to 8,192
============================= ============= =============

Every decode job has K of at least 36 (section 6.1), so its N is at least 64.

Figures in this manual that name no make target are design values computed from
the schedule, not measurements.

2. Ports
========

2.1 Signals
-----------

Every port is synchronous to ``clk``, except that ``rst_ni`` is asserted
asynchronously (section 2.4). The AXI ports are packed request and response
structs whose types are parameters of ``shm_top``. The defaults are defined in
``shm_pkg``.

The top-level ports are listed in the table below.

============== ========= ======================= ======================================
Port           Direction Type                    Description
============== ========= ======================= ======================================
clk            in        logic                   Clock, 400 MHz
rst_ni         in        logic                   Reset, active low, asynchronous assert
axi_req_o      out       axi_req_t               AXI4 master request (AW, W, AR, B/R ready)
axi_rsp_i      in        axi_rsp_t               AXI4 master response
lite_req_i     in        lite_req_t              AXI4-Lite slave request
lite_rsp_o     out       lite_rsp_t              AXI4-Lite slave response
irq_o          out       logic                   Interrupt, active high, level
============== ========= ======================= ======================================

The parameters are listed in the table below.

============== ================================ ======================================
Parameter      Default                          Description
============== ================================ ======================================
CFG            SHM_CFG_LARGE                    Build configuration (SHM_CFG_SMALL)
axi_req_t      shm_axi_req_t                    AXI4 request struct
axi_rsp_t      shm_axi_rsp_t                    AXI4 response struct
lite_req_t     shm_lite_req_t                   AXI4-Lite request struct
lite_rsp_t     shm_lite_rsp_t                   AXI4-Lite response struct
============== ================================ ======================================

The fields of the default structs are listed in the table below, with their
widths in bits. The address fields ``aw`` and ``ar`` of the AXI4 structs each
hold id 4, addr 32, len 8, size 3, burst 2, lock 1, cache 4, prot 3 and qos 4,
and those of the AXI4-Lite request hold addr 32 and prot 3.

============== =================================================================
Struct         Fields
============== =================================================================
shm_axi_req_t  aw, aw_valid 1, w (data 128, strb 16, last 1), w_valid 1,
               b_ready 1, ar, ar_valid 1, r_ready 1
shm_axi_rsp_t  aw_ready 1, w_ready 1, b (id 4, resp 2), b_valid 1, ar_ready 1,
               r (id 4, data 128, resp 2, last 1), r_valid 1
shm_lite_req_t aw, aw_valid 1, w (data 32, strb 4), w_valid 1, b_ready 1, ar,
               ar_valid 1, r_ready 1
shm_lite_rsp_t aw_ready 1, w_ready 1, b_resp 2, b_valid 1, ar_ready 1,
               r (data 32, resp 2), r_valid 1
============== =================================================================

A type that overrides a default must have fields of the same names and widths.
It may have further fields, such as AxREGION or AxUSER, which the block drives
to 0 in its requests and ignores in responses. The AXI4-Lite prot fields are
ignored.

2.2 AXI4 master
---------------

The master has 32-bit addresses, 128-bit data and 4-bit IDs. It issues INCR bursts
of 16-byte beats (AxSIZE = 4). AxCACHE is 0011, AxPROT is 000, AxLOCK and AxQOS
are 0. At most eight read bursts and eight write bursts are outstanding.

Every access covers exactly the 16-byte beats that hold at least one byte of its
data, also for data at any byte alignment, so AxADDR is always a multiple of 16.
A write strobes only the bytes of its data. The beats of an access are split into
bursts at the boundaries listed in the table below. The first burst runs from the
first beat to the next boundary or to the last beat, and every later burst starts
on a boundary, so AxLEN + 1 is the number of beats up to the next boundary or to
the end of the access. Both boundaries divide 4 KB, so no burst crosses a 4 KB
boundary. Software must not place a ring, table, buffer or array so that it runs
past address 0xFFFF_FFFF. The outcome is undefined if it does.

=================================== ========== ==============
Access                              Boundary   Longest burst
=================================== ========== ==============
LLR reads (read ID 2)               1 KB       64 beats
Every other read, every write       256 bytes  16 beats
=================================== ========== ==============

A candidate table is read in accesses of 16 entries, so a table of 18 entries
at an address ending in 0x030 is read as bursts of 13 and 3 beats and then one
of 2 beats. Coded bits are written in accesses of at most 128 bytes, counted
from the first byte of each code block, and a byte that holds bits of both
blocks is written with the second block.

The LLR reads take the longer bursts because they alone are bound by the read
latency. Eight 64-beat bursts in flight can hold 8 KB, where eight 16-beat bursts
hold 2 KB. The reads of a job still wait for a free LLR buffer, and at a read
latency of 150 cycles the buffers, not the bursts, bound the LLR feed (section
5.6). The boundary is a constant of each client's splitter, so the other clients
keep their 16-beat bursts at no cost, and their traffic is that of release 1.1.

Each client has its own ID, so responses of one client return in order. Responses
of different IDs may return in any order. The IDs are listed in the table below.

== ============================== == ==============================
ID Read client                    ID Write client
== ============================== == ==============================
0  Descriptors                    0  Hit records
1  Candidate tables               1  PBCH results
2  LLRs                           2  Coded bits
3  UCI payloads                   3  Completion records
== ============================== == ==============================

R data is always accepted (RREADY is high whenever a read is outstanding), because
a client issues a read only when it can take all of its data. This right is
decided per request, before any of its bursts, and never depends on the burst
length. Rate recovery requests a job's LLRs only into a free LLR buffer that holds
all of them, and the master takes one R beat a cycle of any ID and burst and
passes it to its client, so the 64 beats of an LLR burst are taken as the 16 of
any other burst are.

Bursts of different clients are issued in any order on AR and AW, and the block
accepts R beats of different IDs interleaved. W beats are sent in AW order, and
the W beats of one burst are never interleaved with those of another. Reads and
writes are not ordered against each other, even to the same address.

An SLVERR or DECERR response on any beat of a read or write fails the request it
belongs to. A failed request is still completed on the bus. The remaining bursts
of a failed read are issued, every beat of its bursts is taken and the data from
the failing beat on is discarded, and every beat of a failed write is sent.
Section 5.5 gives the effect on the job.

The longer LLR bursts meet other events with the outcomes listed in the table
below.

=============================================== ==================================================
Meeting                                         Outcome
=============================================== ==================================================
SLVERR or DECERR on a beat inside a 64-beat     The LLR read fails. The rest of the burst and the
LLR burst                                       later bursts of the read are taken and discarded,
                                                and the job fails as in section 5.5
Ring abort after a 64-beat LLR burst of a job   The read is completed with all of its bursts, as
of the ring was issued                          is every request formed before the abort, and the
                                                abort waits for its last R beat (section 5.7)
Eight LLR bursts outstanding                    A read of another client waits for a free read
                                                slot. Each burst that returns its last beat frees
                                                one slot for one waiting burst, and the order
                                                among waiting clients is free
Reset                                           As for every burst (section 2.4). A burst cut off
                                                is never resumed or completed
=============================================== ==================================================

2.3 AXI4-Lite slave
-------------------

The slave has 32-bit addresses and data and decodes address bits [11:2] only.
An access whose address has bits [1:0] set therefore goes to the word at its
address with those bits cleared. A write may present AW and W in either order or
in the same cycle. The slave holds whichever arrives first and completes the
write when both are present. It accepts one write and one read at a time. Byte
strobes are honoured. A write to a read-only register is ignored and completes
with OKAY, and so does every other write that the register map ignores in whole
or in part. An access to an unmapped address, including the counters of an
engine that the build does not have, completes with SLVERR, and a read of it
returns zero.

A write is accepted in the cycle of the later of its AW and W handshakes, and a
read in the cycle of its AR handshake. A write takes effect at the end of the
cycle after the one in which it is accepted, and its B response is valid from
the cycle after that. A read returns the values that the registers hold in the
cycle after the one in which it is accepted. A read accepted in the same cycle
as a write therefore returns the state before the write, also in other
registers that the write changes, and a read accepted in any later cycle
returns the state after it. A write acts on the state that a read accepted in
the same cycle returns. Section 3.2 gives the timing of changes made by the
block itself.

2.4 Reset
---------

The block has one reset domain. ``rst_ni`` is asserted asynchronously and must be
deasserted synchronously to ``clk``, after it has been low for at least two
rising edges of ``clk``. It must be asserted together with the reset of the AXI
interconnect and of the register bus master, because a burst cut off by a reset
is never resumed or completed. While ``rst_ni`` is low every AXI valid and
ready output is low and every register holds its reset value. An access
presented in the first cycle after ``rst_ni`` rises completes normally.

3. Registers
============

3.1 Map
-------

The registers are 32 bits wide. Reserved bits read zero. Indices (PROD, CONS) are
free-running 16-bit counters, and the entry used is the index modulo the ring size.

The global registers are listed in the table below.

====== ============= ====== =========== ==================================================
Offset Name          Access Reset       Fields
====== ============= ====== =========== ==================================================
0x000  ID            RO     0x53484D53  Block identifier
0x004  BUILD         RO     see text    [3:0] engines, [15:8] f/g elements per path,
                                        [19:16] paths per engine
0x008  CTRL          RW     0x0         [0] EN, fetch descriptors
0x00C  STATUS        RO     0x1         [0] IDLE, no job open and no AXI transfer outstanding
0x010  IRQ_STATUS    W1C    0x0         [0] CPL, [1] ERR, [2] ABORT
0x014  IRQ_ENABLE    RW     0x0         [0] CPL, [1] ERR, [2] ABORT
0x018  COAL_COUNT    RW     0x1         [15:0] completions per interrupt (0 acts as 1)
0x01C  COAL_TIMER    RW     0x0         [23:0] cycles after the oldest unsignalled
                                        completion (0 disables the timer)
0x020  ERR_STATUS    W1C    0x0         [0] CPL_WR, completion write failed;
                                        [7:4] DESC, descriptor read failed on ring 3 to 0
0x024  ERR_ADDR      RO     0x0         Address of the failed completion record write
0x028  VERSION       RO     0x00010001  [31:16] major release, [15:0] minor release.
                                        Reads 1.1
====== ============= ====== =========== ==================================================

Ring r (0 search sets, 1 PBCH, 2 UCI encode, 3 maintenance) has the registers below
at 0x100 + 0x20 r.

====== ============= ====== =========== ==================================================
Offset Name          Access Reset       Fields
====== ============= ====== =========== ==================================================
+0x00  RING_BASE     RW     0x0         [31:6] base address, 64-byte aligned
+0x04  RING_SIZE     RW     0x1         [3:0] log2 of the number of entries, 1 to 15
+0x08  RING_PROD     RW     0x0         [15:0] producer index (doorbell)
+0x0C  RING_CONS     RO     0x0         [15:0] consumer index
+0x10  RING_CTRL     RW     0x0         [0] EN, [5:4] PRIO, [8] ABORT (writing 1 starts
                                        an abort, reads 0)
+0x14  RING_STAT     W1C    0x0         [0] STOPPED, writing 1 restarts the ring;
                                        [1] ABORTING (read-only); [2] ABORT_DONE
====== ============= ====== =========== ==================================================

The completion ring has the registers below.

====== ============= ====== =========== ==================================================
Offset Name          Access Reset       Fields
====== ============= ====== =========== ==================================================
0x200  CPL_BASE      RW     0x0         [31:4] base address, 16-byte aligned
0x204  CPL_SIZE      RW     0x1         [3:0] log2 of the number of entries, 1 to 15
0x208  CPL_PROD      RO     0x0         [15:0] producer index
0x20C  CPL_CONS      RW     0x0         [15:0] consumer index
0x210  CPL_CTRL      RW     0x0         [0] EN
0x214  CPL_STAT      W1C    0x0         [0] STOPPED, writing 1 restarts the ring
====== ============= ====== =========== ==================================================

Engine e has the read-only counters below at 0x300 + 0x10 e. They count from
reset and wrap at 2^32.

====== ============= ====== =========== ==================================================
Offset Name          Access Reset       Fields
====== ============= ====== =========== ==================================================
+0x00  ENG_BUSY      RO     0x0         Cycles with a job in decode
+0x04  ENG_JOBS      RO     0x0         Decode jobs finished, LLR errors included
+0x08  ENG_EARLY     RO     0x0         Decode jobs ended by early exit
+0x0C  ENG_MOVED     RO     0x0         Waiting jobs that left this engine for the other
                                        (section 5.6), always 0 in the small build
====== ============= ====== =========== ==================================================

BUILD reads 0x0008_2002 in the large build and 0x0008_0801 in the small build.

Addresses 0x340 + 0x10 e are kept for ENG_RETRY of engine e (section 8.5),
which this revision does not build. An access to them completes with SLVERR,
as for any unmapped address.

RING_BASE and RING_SIZE ignore writes while RING_CTRL.EN of their ring is set,
and CPL_BASE and CPL_SIZE while CPL_CTRL.EN is set, whatever the values of
CTRL.EN, STOPPED and ABORTING. A RING_SIZE or CPL_SIZE write of 0 is taken as 1
and reads back as 1.

RING_PROD may be written at any time, but software must only advance it. Between
CONS and PROD there must never be more descriptors than the ring holds, and a
write that moves RING_PROD back gives an undefined outcome, because the block
may already have read the descriptors it takes back. In the same way CPL_PROD
minus CPL_CONS must stay between 0 and the size of the completion ring, also
when CPL_SIZE is changed while the ring is disabled. The outcome is undefined
otherwise.

STATUS.IDLE reads 0 while any descriptor has been read and not completed, while
any completion record waits to be written, and while any ring has
RING_STAT.ABORTING set.

3.2 Timing and same-cycle outcomes
----------------------------------

The block changes registers on its own at fixed distances from events at the
ports. These distances are listed in the table below, where n is the cycle of
the event and a change is returned by reads accepted in the cycle given or in
any later one (section 2.3). ``irq_o`` follows IRQ_STATUS and IRQ_ENABLE in the
cycle after the one given, which is the first in which the register holds the
new value.

========================================== ==================================== ==================
Event in cycle n                           Change                               Reads see it from
========================================== ==================================== ==================
Register write accepted                    The written register and every       n + 1
                                           register that the write changes,
                                           such as RING_STAT.ABORTING after
                                           RING_CTRL.ABORT and RING_CONS after
                                           an enable clear
B with OKAY of a completion record write   CPL_PROD incremented, and            n + 1
                                           IRQ_STATUS.CPL set when the count
                                           reaches COAL_COUNT
B with OKAY of the oldest unsignalled      IRQ_STATUS.CPL set by the timer      n + 1 + COAL_TIMER
completion
COAL_COUNT or COAL_TIMER write accepted    IRQ_STATUS.CPL set                   n + 2
with a value that the count or the time
waited has already reached
B with SLVERR or DECERR of a completion    CPL_STAT.STOPPED, ERR_STATUS.CPL_WR, n + 1
record write                               ERR_ADDR and IRQ_STATUS.ERR set
Last R beat of a descriptor read that      ERR_STATUS.DESC, IRQ_STATUS.ERR and  n + 4 at the
failed                                     RING_STAT.STOPPED set, RING_CONS set earliest
                                           (section 5.5)
B of the last completion record of an      ABORTING cleared, RING_STAT.STOPPED, n + 2
abort, written after the wait of section   RING_STAT.ABORT_DONE and
5.7                                        IRQ_STATUS.ABORT set
ABORT write accepted, with no record to    As above                             n + 7
write and no transfer of the ring
outstanding
========================================== ==================================== ==================

A descriptor read error takes effect when the failed descriptor is reached in
ring order, after every descriptor read before it on the same ring has been
handed to its unit (section 5.1). It can therefore come later than the earliest
cycle given.

Requests that meet on one register or resource have the outcomes below.

=============================================== ==================================================
Meeting                                         Outcome
=============================================== ==================================================
RING_PROD write and a descriptor fetch decision The fetch logic sees the new index from the next
                                                cycle. Software cannot observe the order, except
                                                through a FENCE (section 5.1).
IRQ_STATUS, ERR_STATUS or RING_STAT.ABORT_DONE  The bit stays set. The event is not lost.
write-one-to-clear and a hardware set of the
same bit
RING_STAT or CPL_STAT restart and a new error   The ring stays stopped.
in the same cycle
CPL_CONS write and a completion ring full check The check sees the new index from the next cycle.
Read and write accepted in one cycle            The read returns the state before the write
                                                (section 2.3).
Counter read and increment in one cycle         The read returns the value before the increment.
AW before W, W before AW, both together         The same write. B follows the later of the two.
CTRL.EN or RING_CTRL.EN cleared with a fetch    The fetch completes and its descriptor is
in flight                                       processed. A fetch is in flight when its AR was
                                                raised in or before the cycle after the one in
                                                which the write is accepted. No descriptor AR
                                                of the ring, or of any ring for CTRL.EN, is
                                                raised later.
CPL_CTRL.EN cleared with a completion record    The write completes, also when its AW is raised
write started                                   after the clear, and CPL_PROD counts it on OKAY.
                                                After SLVERR or DECERR the same record is
                                                written first once the ring is enabled and
                                                restarted, at the CPL_BASE that is then set. No
                                                other record write starts while the ring is
                                                disabled.
RING_CTRL.ABORT write while RING_STAT.ABORTING  The second abort is ignored. The other fields
is set                                          of the write are taken.
RING_STAT restart (STOPPED written 1) while     Ignored. The ring stops when the abort ends.
RING_STAT.ABORTING is set
RING_PROD write during an abort                 The index is taken. The descriptors it adds
                                                are read after the ring is restarted.
B of a completion record write in the cycle in  The completion is signalled by that set and
which the count or timer condition sets         counts toward no later one.
IRQ_STATUS.CPL
=============================================== ==================================================

By the rule of section 2.3, a restart or an ABORT accepted in the last cycle in
which RING_STAT.ABORTING reads 1 is ignored, and one accepted in the next cycle
acts normally.

4. Memory formats
=================

All multi-byte fields are little endian. Word w of a record is bytes 4w to 4w + 3.
Reserved fields are written as zero by the block and ignored when read.

4.1 Descriptor
--------------

A descriptor is 64 bytes. Word 0 bits [7:0] hold its type and word 1 holds a
32-bit cookie that is copied into the completion record. The types are listed in
the table below.

====== ============= =============================================
Type   Name          Ring
====== ============= =============================================
0x01   SEARCH        0
0x02   PBCH          1
0x03   UCI           2
0x10   NOP           any
0x11   FENCE         3
====== ============= =============================================

A descriptor whose type is unknown or does not belong to its ring completes with
PARAM_ERR.

The search-set descriptor (type 0x01) is laid out as in the table below.

====== ======== ==============================================================
Word   Bits     Field
====== ======== ==============================================================
0      [7:0]    Type, 0x01
1      [31:0]   Cookie
2      [31:0]   Candidate table address, 16-byte aligned
3      [7:0]    Candidate count, 1 to 64
3      [9:8]    List size code: 0, 1, 2, 3 for lists of 1, 2, 4, 8
3      [12]     EE_DIS, disable early exit
3      [13]     FAST_DIS, decode by the bitwise rule (section 6.8)
3      [31:16]  Metric limit, 0 disables the limit (section 6.6)
4      [31:0]   Hit buffer address, 16-byte aligned
5      [15:0]   Hit buffer capacity in records
6      [31:0]   DCI sizes A0 to A3 in bytes 0 to 3, each 1 to 140, 0 if unused
7      [3:0]    RNTI enable, bit t enables RNTI t
8      [31:0]   RNTI 0 in [15:0], RNTI 1 in [31:16]
9      [31:0]   RNTI 2 in [15:0], RNTI 3 in [31:16]
====== ======== ==============================================================

A search-set descriptor completes with PARAM_ERR, and nothing is read or decoded,
when the candidate count is 0 or above 64, an address is not 16-byte aligned, no
size is used, a size is above 140, or no RNTI is enabled.

The PBCH descriptor (type 0x02) is laid out as in the table below. Its list
size code, EE_DIS, FAST_DIS and metric limit sit at the bit positions that they have in
the search-set descriptor. Word 3 bits [7:0] are reserved.

====== ======== ==============================================================
Word   Bits     Field
====== ======== ==============================================================
0      [7:0]    Type, 0x02
1      [31:0]   Cookie
2      [31:0]   LLR address, any byte alignment
3      [9:8]    List size code: 0, 1, 2, 3 for lists of 1, 2, 4, 8
3      [12]     EE_DIS, disable early exit
3      [13]     FAST_DIS, decode by the bitwise rule (section 6.8)
3      [31:16]  Metric limit, 0 disables the limit (section 6.6)
4      [13:0]   E, the number of LLRs, 864
5      [9:0]    Cell identity N_ID, 0 to 1,007
5      [23:16]  L_max, 4, 8 or 64
6      [31:0]   Result address, 16-byte aligned
====== ======== ==============================================================

Word 3 bits [11:10] of search-set and PBCH descriptors are kept for the start
list of section 8.1, which this revision ignores.

A PBCH descriptor completes with PARAM_ERR, and nothing is read or decoded, when
E is not 864, N_ID is above 1,007, L_max is not 4, 8 or 64, or the result
address is not 16-byte aligned.

The UCI encode descriptor (type 0x03) is laid out as in the table below.

====== ======== ==============================================================
Word   Bits     Field
====== ======== ==============================================================
0      [7:0]    Type, 0x03
1      [31:0]   Cookie
2      [31:0]   Payload address, any byte alignment
3      [10:0]   A, the number of payload bits, 12 to 1,706
4      [13:0]   E, the number of coded bits, 1 to 8,192
5      [31:0]   Output address, any byte alignment
====== ======== ==============================================================

A UCI descriptor completes with PARAM_ERR, and nothing is read or written, when
A is below 12 or above 1,706, E is 0 or above 8,192, or E_r is below K_r + n_PC
(section 7.1), so that a code block would have fewer output bits than
information and parity-check bits.

NOP (0x10) and FENCE (0x11) carry only the type and the cookie.

4.2 Candidate entry
-------------------

The candidate table holds 16-byte entries, laid out as in the table below.

====== ======== ==============================================================
Word   Bits     Field
====== ======== ==============================================================
0      [31:0]   LLR address, any byte alignment
1      [13:0]   E, the number of LLRs
1      [19:16]  Size mask, bit s tries size s
====== ======== ==============================================================

The LLRs are E consecutive bytes. The value of each is the two's complement
number in bits [5:0], bits [7:6] are ignored, and -32 is read as -31. A positive
LLR favours bit 0.

4.3 Hit record
--------------

A hit record is 32 bytes, laid out as in the table below. Record h of a set is
written at the hit buffer address plus 32 h.

====== ======== ==============================================================
Word   Bits     Field
====== ======== ==============================================================
0      [7:0]    Candidate index
0      [9:8]    Size index
0      [11:10]  RNTI index
0      [31:16]  RNTI value
1      [15:0]   Path metric of the decoded path
1      [23:16]  A
2 to 6          Payload: bit a_i of the DCI at byte 8 + i / 8, bit i mod 8
7               Reserved
====== ======== ==============================================================

Payload bits at and above A are zero. Word 0 bits [15:12] are kept for the
list size of section 8.4 and are written as 0 in this revision.

4.4 Completion record
---------------------

A completion record is 16 bytes, written in one beat at CPL_BASE + 16 (CPL_PROD
modulo the ring size), laid out as in the table below.

====== ======== ==============================================================
Word   Bits     Field
====== ======== ==============================================================
0      [31:0]   Cookie, 0 when COOKIE_VALID is 0
1      [15:0]   Descriptor index (the free-running RING_CONS value at which
                it was read)
1      [17:16]  Ring
1      [30]     COOKIE_VALID, the cookie field holds the descriptor's cookie
1      [31]     Phase, the inverse of bit CPL_SIZE of CPL_PROD at the write
2      [7:0]    Status
2      [31:16]  Result count, hit records written by a search set
3      [15:0]   Skipped count of a search set
3      [23:16]  Failing candidate index, 0xFF when none
====== ======== ==============================================================

COOKIE_VALID is 1 when the descriptor was read without error. It is 0 for a
descriptor whose read failed, for one whose read was still in flight when its
ring was aborted, and for one that completed without being read (section 5.7).

The result count is the number of hit records written for a search set, 1 for
a PBCH job whose record has HIT set (also when its record write failed) and 0
otherwise. The skipped count of a search set is that of section 5.4, and its
failing index is 0xFF except after an LLR read error (section 5.5). Every other
record, and every PARAM_ERR, DESC_ERR and ABORTED record, has skipped count 0
and failing index 0xFF.

The status codes are listed in the table below.

====== ============= ================================================================
Code   Name          Meaning
====== ============= ================================================================
0x00   OK            Completed
0x01   OVERFLOW      More hits than the hit buffer holds, the excess was dropped
0x10   PARAM_ERR     A descriptor field is out of range, nothing was done
0x11   DESC_ERR      The descriptor read failed, the ring is stopped
0x12   READ_ERR      A candidate table, LLR or UCI payload read failed
0x13   WRITE_ERR     A hit record, PBCH result or coded-bit write failed
0x14   ABORTED       The ring was aborted before the job completed
====== ============= ================================================================

4.5 PBCH result record
----------------------

A PBCH job writes one 16-byte record at its result address in one beat, laid
out as in the table below. The bits are those of 38.212 clause 7.1.1 after the
block has removed the scrambling and the interleaving (section 6.7). When the
job is not a hit (section 6.6), every field except EARLY_EXIT is zero.

====== ======== ==============================================================
Word   Bits     Field
====== ======== ==============================================================
0      [23:0]   BCH transport block, bit a-bar_i at bit i
1      [3:0]    SFN bits 3 to 0 (a-bar_24 is SFN bit 3, a-bar_27 is SFN bit 0)
1      [4]      Half-frame bit, a-bar_28
1      [7:5]    a-bar_29 at bit 7, a-bar_30 at bit 6, a-bar_31 at bit 5. For L_max
                of 64 these are SS/PBCH block index bits 5 to 3. For L_max of 4
                or 8, bit 7 is k_SSB bit 4 and bits 6 and 5 are reserved bits
1      [8]      HIT, the job is a hit (section 6.6)
1      [9]      EARLY_EXIT, the decode ended by early exit
1      [31:16]  Path metric of the decoded path
2 to 3          Reserved
====== ======== ==============================================================

Word 1 bits [15:12] are kept for the list size of section 8.4 and are written
as 0 in this revision.

4.6 UCI payload and coded bits
------------------------------

The payload holds A bits in ceil(A / 8) bytes, bit a_i at bit i mod 8 of byte
i / 8 from the payload address. The bits of the last byte above a_(A-1) are
ignored.

The coded bits g_0 to g_(E-1) are written in ceil(E / 8) bytes, bit g_e at bit
e mod 8 of byte e / 8 from the output address. The bits of the last byte above
g_(E-1) are written as 0, and no byte after it is written.

5. Operation
============

5.1 Rings and fetch
-------------------

A ring is active when CTRL.EN and its RING_CTRL.EN are set and RING_STAT.STOPPED
is clear. The block reads the descriptor at RING_CONS of an active ring when
RING_PROD differs from RING_CONS and the ring has room in its job tracker, and
then increments RING_CONS. A descriptor holds its tracker entry from the
decision to read it until its completion record has its write response. Read
descriptors wait in two prefetch slots per ring and are handed to their units in
ring order. The limits per ring are listed in the table below.

=============================================== ==========
Item                                            Per ring
=============================================== ==========
Descriptors read and not completed              4
Descriptors read and not yet handed to a unit   2
=============================================== ==========

A search set is handed over when the search unit takes it, and the search unit
holds two sets at a time. A PBCH job is handed over when it takes a reorder-window entry
(section 5.6), and a UCI job when the encoder takes it. A NOP, a FENCE and a
descriptor that completes with PARAM_ERR are handled when they reach the head of
the prefetch slots. A descriptor that waits for its unit holds back the
descriptors behind it on the same ring.

Among the rings with a descriptor to read, the highest PRIO is served first.
Rings of equal PRIO are served round robin, so a ring that keeps a descriptor to
read and room for it is passed over at most three times by rings of equal PRIO.
Apart from this bound the order among rings of equal PRIO is free at the ports,
because room in the tracker depends on the units.

RING_CONS counts a descriptor read when the block decides to read it, a few
cycles before its AR is raised. When a write clears CTRL.EN or RING_CTRL.EN or
aborts the ring, the reads of the ring whose AR has not been raised by the
cycle after the one in which the write is accepted are cancelled, and
RING_CONS steps back by their number, at most two, so a read of RING_CONS can
see it fall. After an enable clear these descriptors are read once the ring is
active again. After an abort they complete as never read (section 5.7).

Every descriptor index of a ring completes exactly once, and the completions of
one ring are written in ring order. When a descriptor read fails, the reads of
later descriptors of the ring that are already under way are discarded
(section 5.5), and those descriptors are read again after the restart. The jobs
of different rings complete in any order.

A NOP completes with OK. A FENCE records RING_PROD of rings 0 to 2 in the cycle
in which the block decides to read its descriptor, and a RING_PROD write that
takes effect in that cycle is not seen. When the read is cancelled and decided
again, the FENCE records the indices again. It completes with OK once each of
those rings has written the completion records of every descriptor below its
recorded index. A FENCE therefore waits for descriptors that were posted before
it but not yet read, also on a disabled or stopped ring.

5.2 Completion ring
-------------------

A job completes by writing its completion record. The record of a search set is
written only after every hit record of the set has its write response. At most
one completion record write is outstanding, so the AW of a record follows the B
of the one before it. CPL_PROD is incremented after the record's own write
response. When CPL_PROD minus CPL_CONS equals the ring size, or the completion
ring is disabled or stopped, completions wait and the block stalls behind them
with nothing lost.

A completion record write that ends in SLVERR or DECERR sets CPL_STAT.STOPPED,
ERR_STATUS.CPL_WR and IRQ_STATUS.ERR, and ERR_ADDR records its address. The
record is written again after software restarts the ring.

5.3 Interrupt
-------------

``irq_o`` is high when any bit is set in both IRQ_STATUS and IRQ_ENABLE.
IRQ_STATUS.CPL is set when the number of completions written since the count
last restarted is at least COAL_COUNT, or when at least COAL_TIMER cycles have
passed since CPL_PROD was incremented for the oldest of those completions. Both
conditions are evaluated in every cycle. A write that lowers COAL_COUNT or
COAL_TIMER to a value that the count or the time waited has already reached
therefore sets CPL at once. The time waited is counted from the oldest
unsignalled completion also while COAL_TIMER is 0, so a write of COAL_TIMER from
0 sets CPL at once only when that time has reached the new value. The count and
the timer restart whenever CPL is set by either condition, also when the bit is
already set. IRQ_STATUS.ERR is set by a descriptor read error or a completion
record write error, and IRQ_STATUS.ABORT when an abort ends. Section 3.2 gives
the cycles of these changes.

5.4 Search sets
---------------

A search set is expanded in candidate order and, within a candidate, in size
order into decode jobs, one for each size that is used by the set and set in the
candidate's size mask. Every job tries the set's enabled RNTIs together.

For a size with payload A the padded size is A' = max(A, 12) and K = A' + 24. A
job is not decoded, and counts as skipped, when K is above E or E is 0 or above
8,192. A job whose LLR address, E and A equal those of an earlier job of the same
set is a duplicate. It is neither decoded nor counted as skipped, also when the
earlier job was skipped, and its result is the earlier job's, so a hit is
reported once, at the earlier job.

Hit records are written in expansion order. A hit record write that fails does
not stop the set, and every later hit record is still written. When a set has
more hits than its capacity, the first hits fill the buffer, the rest are
dropped, and the set completes with OVERFLOW. The result count is the number of
hit records written, including any whose write failed.

5.5 Errors
----------

The outcomes of errors are listed in the table below.

=============================== ========================================================
Event                           Outcome
=============================== ========================================================
Descriptor field out of range   PARAM_ERR, nothing is read or decoded
Descriptor read error           When the descriptor is reached in ring order,
                                DESC_ERR with COOKIE_VALID 0, ERR_STATUS.DESC and
                                IRQ_STATUS.ERR set, RING_STAT.STOPPED set. Descriptors
                                of that ring already being read are discarded and
                                RING_CONS is set to the failed index plus 1
Candidate table read error      READ_ERR, result count 0, skipped count 0, failing
                                index 0xFF. The whole table is read before the first
                                job of the set is expanded, so the set reads no LLR
                                and writes no hit record
LLR read error                  See below for a search set. A PBCH job completes with
                                READ_ERR and writes no result record
Hit record write error          WRITE_ERR once the set's jobs are done, with the
                                result count and skipped count of the whole set
PBCH result write error         WRITE_ERR
UCI payload read error          READ_ERR. The whole payload is read before the first
                                coded-bit write, so no coded bit is written
Coded-bit write error           WRITE_ERR after every write of the job has its
                                response. Other bytes of the output may be written
Completion record write error   Section 5.2
=============================== ========================================================

An LLR read error takes effect when the failing job is reached in expansion order.
Every hit of an earlier job is written, the results of that job and of every later
job are discarded, and the set completes with READ_ERR, the number of hits
written, the skipped count of the jobs before it, and its candidate index as the
failing index. The record therefore does not depend on engine or bus timing.

When several conditions apply to a set, the status is READ_ERR before WRITE_ERR
before OVERFLOW.

5.6 Decode queue and dispatch
-----------------------------

Search-set jobs and PBCH jobs share one decode queue and one reorder window of
32 jobs. The window keeps the result of each of its entries, payload included,
so no job waits for another to be dispatched. A search-set job enters the queue
when it is expanded (section 5.4). Skipped and duplicate jobs are never
decoded, so they take a window entry but never wait for dispatch. A PBCH
descriptor becomes one decode job (section 6.7). It takes a free window entry
ahead of the search-set expansion and holds it until it retires. The PBCH ring
holds at most four entries, one for each descriptor in its tracker
(section 5.1), so it is never held out by search sets and cannot starve them.
Jobs retire in the order in which they entered the queue, whatever the order in
which they are decoded. Hit records are written when their jobs retire, in
expansion order (section 5.4). A PBCH result record is written when its job
retires, and the completion follows its write response.

A job is dispatched when rate recovery takes it. Rate recovery then reads the
job's LLRs into a buffer of its own and recovers them there, and the job's
construction is looked up in the construction store in the same cycle, so that
both are prepared before any engine slot is given to the job. The buffers and
store entries are listed in the table below.

============================= ============= =============
Item                          Large build   Small build
============================= ============= =============
LLR buffers (B)               7             3
Construction store entries    8             4
Expanded search jobs waiting  32            32
for dispatch, at most (the
whole window)
============================= ============= =============

An entry of the construction store holds every row of one decode construction
(roles, node types, interleaver rows and the parameter row) and is keyed on A,
A', K, E, N, the rate-matching mode and the CRC kind. A' alone is not a key,
because the known-zero bits, and with them the roles and node types, depend on
A. A dispatched job whose key equals that of an entry uses the entry, also
while the entry's construction runs. Otherwise the job takes the least recently
used free entry, and its construction starts there. An entry is free when no
job uses it, no slot fill reads it and its construction has ended, so a
construction is never overwritten. No job of either ring is dispatched while no
entry is free, also when its key equals that of an entry, because the lookup is
kept out of the dispatch decision for timing. A job uses its entry from
dispatch until it starts or is dropped. A construction is not tied to a ring
and always completes, so an abort never leaves a partial entry.

LLR sharing (R) is specified below and is not built in this revision, whose rate recovery reads the LLRs of every job from memory. The port checks below allow both. A dispatched job reads no LLRs from memory when, as rate recovery takes it, an
earlier job of the same ring with the same LLR address, E, N and rate-matching
mode holds a buffer that is not freed in that cycle. The other DCI sizes of one
candidate are the usual case, because their recovered LLRs are the same. The
job takes a buffer of its own, and once the LLRs of the earlier job are
recovered without error, rate recovery copies them into that buffer, 16 a cycle,
which takes N / 16 cycles. The earlier job is the source, and of several such
jobs the one dispatched first. A job holds its buffer from its dispatch until
the buffer is freed, as given below. A source buffer is kept until every copy
from it has ended, also after its own job has started or left the buffer. When
the source's read ends in an error, no copy is made, and every job that waits
to share it reads its own LLRs from memory, so the outcome of each job is that
of its own read. Sharing therefore never changes a record. Whether a job shares
depends on engine and bus timing and is free at the ports. The LLR bytes of a
job must not change while the job is open, as for any data that the block
reads.

Dispatched jobs are given engine slots in the order of dispatch, each as soon
as a slot is free. The slot goes to an idle engine if there is one, otherwise
to the engine with fewer occupied slots, otherwise to the engine whose decode
is predicted to end first. When the job gets its slot, its construction rows
are written from its store entry and its LLRs from its buffer at the same time,
one row and 16 LLRs a cycle. The slot is loaded when both are complete, about
N / 16 + 17 cycles after it is given once the construction and the LLRs are
ready, of which N / 16 + 12 are rows. In
the small build the buffer is freed when the last LLR row reaches the slot. In
the large build it is held until the engine takes the job for decoding, so that
the job can move. An engine takes a loaded job for decoding in the cycle after
its previous decode ends, or, when its two-entry result buffer is then full,
in the first cycle after that in which it has room. After a decode stopped by
an abort, the next job is taken one cycle later.

In the large build a job that waits in a loaded slot while its engine decodes
another job moves to the other engine in any cycle in which all of the
conditions below hold.

* The other engine decodes nothing, has no job in either slot and holds no
  result that the search unit has not taken.
* No dispatched job is waiting for a slot or being offered to an engine, and
  the construction store's fill queue has room.
* The decoding engine is not in the last cycle of its decode.
* The decoding engine's predicted rest of its decode, from N and K, is above
  128 cycles. At N 512 the prediction exceeds the full decode by about 65 to
  80 cycles, and a move costs a reload of up to about 60 cycles.
* The job's ring is not aborting.

The job leaves its slot in that cycle and is given a slot of the idle engine as
a dispatched job would be. Its rows are written again from its store entry, and
its LLRs again from its buffer. At most one job moves in a cycle. A moved job is
decoded exactly once, on the engine that takes it, and is counted there in
ENG_BUSY, ENG_JOBS and ENG_EARLY. ENG_MOVED of the engine that it left counts
the move. A job can move again, back, only after the engine that took it has
started another job ahead of it.

When and whether a job moves depends on engine and bus timing and is free at
the ports. The checks below hold there.

* ENG_MOVED reads 0 in the small build (section 3.1).
* A move never changes a record.
* No job reads its LLRs from memory more than once, also when it moves, and a
  job that shares the LLRs of another reads none. Every beat of a decoded
  job's LLRs is read from memory at least once, by the job or by an earlier
  job of its ring with the same LLR address, E, N and mode.
* The sums of ENG_JOBS and ENG_EARLY over the engines are those of section 6.6,
  within its bounds after an LLR error.

The move meets other events in the outcomes below.

=============================================== ==================================================
Meeting                                         Outcome
=============================================== ==================================================
Start of the waiting job                        Cannot meet a move. An engine starts a job only
                                                when it decodes nothing, and a job moves only
                                                while its engine decodes another
End of the decode beside the waiting job        The job does not move in that cycle. It starts
                                                on its own engine in the next cycle when the
                                                result buffer has room, and otherwise waits
                                                there for room
Abort of the waiting job's ring                 The job does not move. In the cycle after a
                                                move, an abort finds the job in the new slot,
                                                which is dropped as any slot being loaded
                                                (section 5.7)
Abort of the decoding job's ring                The decoding job stops (section 5.7). The
                                                waiting job does not move in that cycle, because
                                                its engine then decodes nothing
Result of either engine                         Independent of the move
LLR read error of the waiting job               The job can move. It returns its LLR error from
                                                the engine that takes it, without decoding
LLR read error of another job of the set        The error is applied in expansion order as
                                                before. A moved job of the set that comes after
                                                the failing job is decoded and its result is
                                                discarded
Abort of the ring of a job whose construction   The construction completes and the entry stays
runs in the store                               valid. A later job with the same key, of either
                                                ring, uses it
Reset                                           Every slot, buffer, store entry and move is
                                                cleared
=============================================== ==================================================

Sharing meets other events in the outcomes below.

=============================================== ==================================================
Meeting                                         Outcome
=============================================== ==================================================
Abort of the ring                               The source and every job that shares with it are
                                                of that ring and are dropped as any job of the
                                                ring. A copy that has started runs to its end
                                                and its buffer is freed then. A copy that has
                                                not started is not made. No row of either
                                                reaches a slot
Source job moves                                The copy reads the same buffer, because a move
                                                leaves the LLRs in it
Source job starts, or its last row reaches its  Its buffer is freed once every copy from it has
slot in the small build, before a copy has      ended
ended
LLR read error of the source                    The source returns its LLR error. Every job that
                                                waits to share it reads its own LLRs
A third job with the same LLR address, E, N,    It shares with the job dispatched first among
mode and ring                                   those that hold a buffer
Source buffer freed in the cycle in which rate  The buffer is not a source, and the job reads
recovery takes the job                          its own LLRs unless another buffer qualifies
Job of another ring with the same LLR address   Reads its own LLRs. Jobs of different rings never
                                                share
Reset                                           Every buffer, copy and source is cleared
=============================================== ==================================================

The dispatch order follows the rules below.

* Among the search-set jobs that have been expanded and not yet dispatched, the
  job with the largest N goes first, and of jobs with equal N the one expanded
  first.
* PBCH jobs are dispatched in ring order.
* The search-set job chosen by the first rule and the oldest PBCH job are
  offered together. The job of the ring with the higher RING_CTRL.PRIO goes
  first, and rings of equal priority alternate.

A job is therefore never dispatched ahead of an earlier job of the same set
whose N is at least as large, which can be seen at the ports in the order of
the first LLR read of each job that reads its LLRs. Which jobs wait together depends on engine and
bus timing, so the order of any other pair of LLR reads is free at the ports.
Which engine decodes a job is free, and so is the split of ENG_JOBS and
ENG_EARLY between the engines. Dispatch order never changes a record.

When a search set has an LLR read error, jobs of the set that come before the
failing job in expansion order are dispatched and decoded as usual, also when
the failing job was dispatched first, and their hits are written. Jobs that
come after it and are not dispatched when its result reaches the search unit
are never dispatched (section 6.6).

The feed is sized with the schedule model of ``make feed-model``. It runs two
mixes through a cycle model of the LLR reads, the buffers, construction, slot
fills and both engines, with decode times from the reference model's fast rule
on the engine's schedule. The test mix is the busy test's mix, and both mixes
are defined below. On seed 1 the model gives the release 1.0 busy figures under
the fast rule within 1.5 to 2.3 points, on the high side. Each mix is run over
seeds 1 to 21 in both orders, 42 busy figures, at the test's memory settings
(read latency of 2 to 24 cycles, 70% of cycles ready on each channel) and again
at a read latency fixed at 150 cycles. The model draws its own LLR bytes, so its
stopping points differ job by job from the testbench's.

The busy test's mix is one search set of 48 candidates at A 40 and the P3
point with early exit, sixteen each at E 108, 216 and 432 (N 128, 256 and 512).
In aggregation-level order they are listed by E, smallest first. Candidates 3,
11, 19, 27, 35 and 43 of that list, two at each E, hide a DCI, and in random
order the list is then shuffled with draws from the seed. The busy figure is
the lower engine's count of decode cycles as a share of the cycles from the
first decode start on either engine to the last decode end.

A candidate that hides no DCI is a noise-only candidate. It carries the
channel's noise alone at the point's Es/N0, with nothing sent. Each of its E
LLRs is round(2sn / sigma^2) limited to [-31, 31] and coded as in section 4.2,
where s is the point's LLR scale (section 6.6) and n is a Gaussian draw of
variance sigma^2 = 1 / (2 Es/N0), one for each LLR. A candidate hiding a DCI
takes the same rounding, limits and coding of 2s(x + n) / sigma^2, with x = +1
for a code bit of 0 and -1 for a code bit of 1. Because x is absent, a
noise-only candidate has weaker LLRs than a random codeword through the same
channel, and its path metrics reach a metric limit later.

The search mix is one search set of 48 candidates at aggregation levels 1 to
16, with E = 108 times the level, as listed in the table below.

===== ====== ========== ====
Level E      Candidates N
===== ====== ========== ====
1     108    12         128
2     216    12         256
4     432    12         512
8     864    8          512
16    1,728  4          512
===== ====== ========== ====

The set is built by the rules below.

* The set enables two sizes, A 39 (size 0) and A 60 (size 1), and one RNTI
  drawn from the seed. Every candidate has size mask 0x3, so the set expands
  into 96 decode jobs over ten pairs of A and E.
* In aggregation-level order the candidates are listed by level, level 1
  first, as the busy test lists its levels.
* Six distinct candidates of that list are drawn from the seed. The first three
  drawn hide a DCI of size 0 and the last three a DCI of size 1, each encoded
  with the set's RNTI and sent through the demodulator model at the P3 point.
  The other candidates are noise-only candidates at the P3 point.
* In random order the list, hidden DCIs included, is then shuffled with draws
  from the seed.
* The E LLR bytes of each candidate are placed as in the busy test, at an offset
  of 0 to 15 bytes from a 16-byte boundary drawn from the seed, with 16 bytes
  left free after them.
* The metric limit is that of the P3 point for the rule in use, and the hit
  capacity is 16.

Every hidden DCI must be found with its size and RNTI, and the busy figure is
taken as for the busy test's mix. The rate of each resource of the feed is given
in the table below, in cycles per job of each mix. The construction with the
store counts one construction for each pair of A and E in a set.

=============================================== ========== ==========
Resource                                        Test mix   Search mix
=============================================== ========== ==========
Decode, fast rule, two engines                  64.8       67.9
Construction without the store (release 1.0)    37.7       41.0
Construction with the store                     2.4        4.5
LLR reads, memory of the test (70% beat rate)   23.9       43.9
LLR reads, latency 150, 16-beat bursts          38.8       57.0
LLR reads, latency 150, 64-beat bursts          23.9       43.9
LLR reads with sharing, memory of the test      23.9       22.0
Buffer read-out, 16 LLRs a cycle                22.7       26.0
Buffer read-out, 32 LLRs a cycle                13.3       15.0
Store rows, one a cycle                         30.7       34.0
Store rows, two a cycle                         15.3       17.0
=============================================== ========== ==========

Without sharing, the LLR reads of the search mix take nearly all the time that
the engines give them, because each candidate is read once for each of its two
sizes and a level 16 candidate reads 108 beats. Both sizes of every candidate
of the search mix have the same N and mode, so with sharing each candidate is
read once, 15.4 beats a job on average, and the row with sharing counts each
candidate's beats once at the test's beat rate. A job that shares still holds
its own buffer from its dispatch, so sharing does not shorten the time for
which the buffers are held.
At a latency of 150 cycles the eight reads in flight hold 2 KB with 16-beat
bursts and 8 KB with 64-beat bursts, and with 64-beat bursts they are as fast
as the beat rate in both mixes.

Construction bounded the feed of release 1.0, and the store removes that bound
whenever jobs repeat their A and E, as the candidates of one search set do. For
release 1.1 the model compared the variants below on the test mix, at the
test's memory settings. The store with the binding and the move of release 1.0
was chosen, because binding a job when an engine can start it, with a copy of
the oldest waiting job in each engine, loaded most jobs twice.

============================================= ============ ============= ============
Variant                                       Lowest busy  Mean busy     Below 92%
============================================= ============ ============= ============
Release 1.0                                   82.3%        88.5%         37
Store, binding and move of release 1.0        86.8%        92.6%         7
Store, copies in both engines, start on the   63.9%        70.2%         42
first free engine
Store, release 1.0 binding without the move   77.1%        89.0%         28
Store and move, 32 LLRs a cycle into slots    87.1%        94.0%         4
Store and move, 32 LLRs a cycle, 9 buffers    89.4%        93.4%         3
============================================= ============ ============= ============

With copies in both engines, only 2 to 5 of about 94 fills a run wrote both
slots at once, because the engines seldom free a slot in the same cycle. Most
jobs were therefore written into two slots one after the other, at 30.7 cycles
each, and the fills could not keep up. Without the move the tail grew from 1.0%
to 5.7% of the window.

The model then added the features below to release 1.1, each alone and in
combinations, for a rework of the feed. The rework aims at 92% busy on both
mixes in every order, which the model must show as 94% to allow for its error
on the high side. Of these features, B64, G1 and E8 are built, R is specified
but not built in this revision (section 2.2 and the rules above), and the
others are not.

====== ===========================================================================
Name   Feature in the model
====== ===========================================================================
W64    Reorder window of 64 jobs with the results held in RAM, and the pick over
       it pipelined, so that it sees a job two cycles after expansion (W64/1:
       one cycle)
F32    Slot fills at 32 LLRs and two construction rows a cycle
S3     A third slot in each engine, the model's bound for fills that overlap the
       decode beside them
G1     The next loaded job starts in the cycle after a decode ends
G0     The next loaded job starts in the cycle in which the decode ends,
       overlapped with its last steps
B64    LLR bursts of up to 64 beats, never across a 4 KB boundary, with eight
       reads in flight as before
T      The predicted rest of a decode taken from the node counts of its
       construction (the full fast decode less the cycles spent, plus 8), and a
       move when it is above 64 cycles
E8     8 construction store entries (E16: 16)
P      Registered hit bits, so that the pick prefers a job whose construction is
       stored among jobs of equal N, and a job whose construction is stored is
       dispatched also when no entry is free
R      A job takes the LLR bytes of the other job of its candidate when that job
       waits with its buffer and both have the same E, N and rate-matching mode.
       It reads nothing from memory and is recovered into its own buffer in
       N / 16 cycles
====== ===========================================================================

The decode row above is that of the noise-only candidates defined above,
whose fast decodes take a mean of 154.0, 51.0 and 93.0 cycles at N 128, 256
and 512 on the test mix. The other rows do not depend on them and moved by at
most 0.3 cycles. The lowest busy figures of ``make feed-model`` with these
candidates are given in the table below, over 42 figures on each mix.

============================================= ========== ========== ========== ==========
Features added to release 1.1                 Test mix   Search mix Test mix,  Search mix,
                                                                    latency    latency
                                                                    150        150
============================================= ========== ========== ========== ==========
None (release 1.1)                            88.3%      78.5%      85.5%      70.5%
G1, B64, E8 (built)                           88.7%      78.3%      89.8%      79.2%
F32, G1, B64, E8, R (chosen for the design)   89.0%      93.1%      89.2%      90.3%
============================================= ========== ========== ========== ==========

The feed was chosen with the earlier noise-only candidates, random coded bits
through the demodulator model, whose stronger LLRs end noise-only decodes
sooner. The tables that follow, up to the end of this section, are the figures
of ``make feed-model`` with those candidates, kept as the record of that
choice, and were not run again. They give the lowest busy, the mean busy and
the count below 92% of 42 figures on each mix at the test's memory settings.

============================================= ====================== ======================
Features added to release 1.1                 Test mix               Search mix
============================================= ====================== ======================
None (release 1.1)                            86.8%  92.6%  7        72.8%  79.4%  42
W64                                           86.5%  94.4%  3        71.2%  79.5%  42
W64/1                                         86.5%  94.3%  4        71.3%  79.6%  42
F32                                           88.5%  95.0%  3        72.8%  80.7%  42
S3                                            84.8%  91.3%  30       71.6%  78.6%  42
G1                                            87.4%  93.7%  7        72.9%  79.7%  42
G0                                            87.8%  94.3%  6        73.2%  80.1%  42
B64                                           86.8%  92.5%  7        73.2%  79.4%  42
T                                             86.8%  92.6%  7        72.8%  79.4%  42
E8 or E16                                     86.8%  92.6%  7        72.9%  81.1%  42
P                                             86.8%  92.6%  7        72.4%  79.9%  42
R                                             86.8%  92.6%  7        86.5%  90.8%  29
F32, G1, B64, E8, R (chosen for the design)   89.9%  94.7%  3        89.9%  94.9%  6
G1, B64, E8, R (modelled)                     87.4%  93.7%  6        87.8%  93.1%  13
G1, B64, E8 (built)                           87.4%  93.7%  6        72.7%  81.8%  42
F32, B64, E8, R                               88.9%  95.1%  4        87.1%  94.1%  8
F32, G1, E8, R                                89.6%  94.7%  3        89.2%  94.8%  7
F32, G1, B64, R                               89.9%  94.7%  3        88.5%  93.6%  11
F32, G1, B64, E8                              89.9%  94.7%  3        73.2%  82.8%  42
F32, G0, B64, E8, R                           89.6%  95.4%  3        89.3%  95.8%  5
F32, G0, B64, E8, P, R                        89.6%  95.4%  3        80.6%  91.8%  19
W64/1, F32, G0, B64, E8, R                    90.2%  97.5%  2        88.2%  95.1%  7
W64, F32, S3, G0, B64, T, E8, P, R            87.2%  97.1%  3        88.9%  93.8%  10
============================================= ====================== ======================

No combination reaches 94% on both mixes, and none reaches it on either mix
alone. The lowest figures stop near 90% because of the tail. In the lowest runs
of the chosen combination hidden DCIs at N 128 and N 256 are among the last
jobs, because the largest-N rule dispatches the smaller jobs last or because
the candidate is among the last to enter the window. The full decode of the
last of them (268 cycles at N 128, 336 to 393 at N 256) then runs alone after
the other engine has finished, 7% to 9% of the window. A hit is known only when
it has been decoded, so no order of dispatch can foresee it. W64 added to the
chosen combination gives 89.4% on the test mix, whose lowest run then ends with
an N 128 hit that the window cannot bring forward, and 86.8% on the search mix.
In the chosen combination the other causes stay small. Slots still loading take
at most 2.8% of an engine on the test mix and 5.4% on the search mix, the start
of a loaded job at most 1.6%, and an engine with no job given to it while jobs
remain to be dispatched at most 4.3% on the search mix.

F32, G1, B64, E8 and R were chosen for the design. B64, G1 and E8 are built,
and R and F32 are not built in this revision. The built combination gives
lowest figures of 87.4% and 72.7% in the model, and with R added 87.4% and
87.8%. Of the
combinations whose lowest figure on both mixes is within 0.5 points of the
best, the chosen one has the fewest figures below 92% (9 of 84), and lowest
figures closer than that depend on where the seeds place their hits rather
than on the feed. The features left
out were rejected for the reasons below.

* W64 shortens the tail of the test mix (at most 6.3% of an engine against
  10.4%) and gives the best test mix figures, but lowers the search mix. There
  the larger window draws the level 8 and level 16 jobs, with 54 and 108 beats
  each, to the front together, and their reads outrun the decodes.
* S3 lowers both mixes, because a third job bound early to one engine lengthens
  the tail.
* G0 gains nothing on G1 in the lowest figures.
* T changes no figure, because the moves were not held back by the prediction.
* P lowers the search mix with R to 80.6%, because preferring a stored
  construction separates the two jobs of a candidate, so that the second no
  longer finds the first waiting with its bytes.
* E16 gives the same figures as E8, because a set of this mix has ten keys.

The chosen features are ranked below by the loss of the lowest figure over both
mixes when each is left out of the choice, per unit of RTL work. The work is an
estimate in units of about a week of design and verification, and the model
gives only the loss. R changes what is seen at the ports, because a job that
takes the bytes of the other job of its candidate reads no LLRs.

======= ========== ============= ===================
Feature Work       Loss without  Loss per unit
======= ========== ============= ===================
R       2          16.6 points   8.3
E8      0.5        1.4 points    2.9
G1      1          2.8 points    2.8
F32     2          2.5 points    1.3
B64     1          0.6 points    0.6
======= ========== ============= ===================

At a read latency fixed at 150 cycles the figures of ``make feed-model`` are
those of the table below, in the same form. B64 gains most there, and the busy
target cannot be met at this latency with any of the features.

============================================= ====================== ======================
Features added to release 1.1                 Test mix               Search mix
============================================= ====================== ======================
None (release 1.1)                            79.1%  86.9%  39       61.6%  65.1%  42
B64                                           80.9%  89.3%  34       64.7%  70.9%  42
F32, G1, B64, E8, R (chosen for the design)   83.4%  91.6%  24       84.3%  90.1%  31
F32, G1, E8, R                                80.3%  88.8%  39       82.4%  89.1%  35
W64/1, F32, G0, B64, E8, R                    86.0%  92.8%  17       83.0%  90.8%  23
============================================= ====================== ======================

Seven buffers are kept from release 1.0. A buffer is held from its dispatch
until its job starts in the large build, so that a waiting job can move, which
takes one buffer beside each decoding engine. The store entries hold the
constructions of the jobs that wait with their buffers when the jobs of a set
use up to eight distinct pairs of A and E in the large build and four in the
small build. A set with more distinct pairs waits for an entry to free, and
then prepares one construction at a time as release 1.0 did. The model pins an entry from the dispatch of a job to its start, as
given above. In the search mix, with ten pairs, E8 gains most at a read latency
of 150 cycles, where more jobs wait with their buffers.

A UCI descriptor becomes one encode job (section 7). The block encodes one or two
code blocks and writes the coded bits, and the completion follows the last write
response. Encode jobs use neither the engines nor the decode queue.

5.7 Ring abort
--------------

Writing 1 to RING_CTRL.ABORT starts an abort of the ring and sets
RING_STAT.ABORTING. The first cycle of the abort is the first in which
RING_STAT.ABORTING is set, the second after the one in which the write is
accepted. No descriptor AR of the ring is raised later than the cycle after the
one in which the write is accepted. An AR raised by then is held until it is
accepted, as AXI requires, and is a descriptor read in flight (table below).
The block removes every job of the ring from the search unit, the decode queue,
rate recovery, construction, the engines and the encoder, and an engine decoding
such a job stops at once. From the first cycle of the abort no new request is
formed for a job of the ring. Requests formed before it, at most three for each
AXI client of the master (section 2.2), are still sent whole with all of their
bursts, and their responses are awaited like those of any other transfer. An
LLR read can hold bursts of up to 64 beats (section 2.2), so the wait ends with
the last beat of its last burst.
Apart from these, the only writes of the ring are the completion records of
the abort. The block then waits until every AXI read and write that it has
issued for a job of the ring has its response, so that no late data reaches a
freed slot or a buffer that software reuses.

The records of the abort are those of every descriptor of the ring that had not
completed at the ABORT write, up to the RING_PROD value at the write. After the
wait the block completes, in ring order, every job of the ring that has not
completed, with ABORTED. Then it completes every descriptor from RING_CONS up to
the RING_PROD value at the ABORT write, without reading it, with ABORTED and
COOKIE_VALID 0, and RING_CONS advances by one with each of these records. An
ABORTED record has result count 0, skipped count 0 and failing index 0xFF.

Which jobs complete with ABORTED depends on engine and bus timing. The rules
below hold at the ports, and the outcome is free within them.

* A job whose completion record AW was raised before the ABORT write was
  accepted completes with its own status.
* Every other job that had not completed may complete with its own status or
  with ABORTED.
* A job whose descriptor read ended without error before the ABORT write was
  accepted completes with COOKIE_VALID 1 and its cookie. When the last R beat
  of the descriptor is taken in the cycle in which the write is accepted, the
  job completes with COOKIE_VALID 1 and its cookie or with COOKIE_VALID 0.

Hit records, PBCH results and coded bits of the ring whose writes were issued
before the abort may be in memory, and one whose write had started may hold any
value. None is written after the ABORTED record of its job.

An engine stops a job of the aborted ring at once. ENG_BUSY counts the cycles
the job spent in decode, and ENG_JOBS and ENG_EARLY do not count it.

An engine slot and a reorder-window entry that held a job of an aborted decode
ring are given to the other decode ring as soon as the engine has dropped the
job, not when the abort ends. The engine drops a job that was decoding, waiting
in a loaded slot or holding its result in the first cycle of the abort, the
first in which RING_STAT.ABORTING is set. A held result is not withdrawn. It is
marked aborted from that cycle and stays offered until the search unit takes
it, which the search unit does within two cycles per engine, and the search
unit discards it. A dispatched job of the ring that has no slot in a cycle in
which RING_STAT.ABORTING is set is dropped, and no job of the ring is given a
slot in such a cycle. Its buffer in rate recovery is freed when its LLR read
has returned, or at once when the read was not yet requested, and its window
entry is given back within B cycles of the first cycle of the abort, one entry
a cycle. These times are inside the block and cannot be seen at the ports. The
unit testbenches check them. A job whose construction rows or LLRs
were still being loaded is dropped in the cycle after the last of them reaches
its slot, because construction and rate recovery always finish a slot, and an
LLR read issued before the abort is answered first. The slot is free for a job
of the other ring from the second cycle after the drop, so that the job is
offered to the engine from the third, and the job's window entry can be
allocated again from the second cycle once the entries ahead of it have retired.
Slots dropped in the same cycle are taken back one a cycle, lowest engine and
slot first, which adds up to three cycles in the large build. A long wait for
the aborted ring's outstanding AXI transfers therefore slows the other ring only
through LLR reads issued before the abort, because later LLR reads of either
ring return behind them on the same AXI ID.

The abort ends in the first cycle in which the wait is over and every record of
the abort has its write response, also when the last record carries a job's own
status or when there is no record at all. ABORTING then clears, and
RING_STAT.STOPPED, RING_STAT.ABORT_DONE and IRQ_STATUS.ABORT are set
(section 3.2). The ring stays stopped until software writes 1 to
RING_STAT.STOPPED. Jobs of the other rings proceed throughout.

The outcomes of an abort that meets other events are listed in the table below.

=============================================== ==================================================
Meeting                                         Outcome
=============================================== ==================================================
Abort of an idle ring                           ABORTED records for any descriptors between
                                                RING_CONS and RING_PROD, then abort-done
Abort of a disabled or stopped ring             The same. The records are written
Descriptor read in flight (last R beat taken    The job completes with ABORTED and COOKIE_VALID 0.
after the cycle in which the ABORT write is     No descriptor error is reported
accepted), with or without an error
Descriptor read that ended with an error in or  Free. The job completes with DESC_ERR and the
before the cycle in which the ABORT write is    flags of section 5.5 if its error took effect
accepted                                        before the first cycle of the abort, and
                                                otherwise with ABORTED and COOKIE_VALID 0, and
                                                no descriptor error is reported. An error takes
                                                effect in ring order (section 3.2)
Second ABORT write during an abort              Ignored (section 3.2)
RING_PROD or RING_CTRL write during an abort    Taken. RING_PROD is not sampled again
                                                (section 3.2)
FENCE on ring 3 waiting on the aborted ring     The FENCE completes after the aborted ring's
                                                records up to its recorded index are written
Abort of ring 3 with a FENCE waiting            The FENCE completes with ABORTED
Result that reaches the tracker after its job   Dropped
was completed
Completion ring full or stopped during an abort The abort waits with it. Nothing is lost
=============================================== ==================================================

6. Decoding
===========

This section gives the rules that the engines follow. A decoder that follows them
gives the same hit records, bit for bit.

6.1 Code construction
---------------------

N and the rate-matching mode follow 38.212 clause 5.3.1 with n_max = 9 and
clause 5.4.1.1. Let n1 be ceil(log2 E) - 1 when E <= (9/8) 2^(ceil(log2 E) - 1)
and K/E < 9/16, and ceil(log2 E) otherwise, and n2 = ceil(log2 (8K)). Then
n = max(min(n1, n2, 9), 5) and N = 2^n. Since K is at least 36 for a DCI, N
is at least 64 for a search set. The mode is repetition when E >= N,
puncturing when E < N and 16K <= 7E, and shortening otherwise.

The frozen set is that of 38.212 clause 5.3.1.2 with n_PC = 0: the pre-frozen
positions of clause 5.4.1.1 (the punctured or shortened positions and, for
puncturing, the extra low-index positions), then the K most reliable remaining
positions of the reliability sequence Q_0^(N-1) as information positions. The
input bits c are interleaved by the input-bit interleaver of clause 5.3.1.1 with
I_IL = 1, c'_k = c_Pi(k), and c'_k is carried by the k-th information position in
increasing index order.

The bits c are the padded payload a' (a_0 to a_(A-1), then A' - A zeros) followed by
the 24 parity bits p_0 to p_23 of CRC24C computed over 24 ones followed by a', with
p_(8+j) inverted where bit 15 - j of the RNTI is 1 (the RNTI most significant bit
first), for j from 0 to 15. The padding bits are known zeros.

6.2 Rate recovery
-----------------

The E input LLRs l_0 to l_(E-1) fill an N-entry buffer w in the order of the
circular buffer of 38.212 clause 5.4.1.2:

* repetition: w_m is the sum of the l_e with e mod N = m, added in increasing e,
  starting from 0 and saturated to [-127, 127] after every addition;
* puncturing: w_m = 0 for m < N - E and w_(N-E+e) = l_e;
* shortening: w_e = l_e for e < E and w_m = 127 for m >= E.

The channel LLR of code bit J(m) is w_m, where J is the sub-block interleaver
pattern of clause 5.4.1.1.

6.3 Successive cancellation
---------------------------

The code bits are x = u G_N with G_N the n-th Kronecker power of F = [[1, 0], [1, 1]]
and no bit reversal. A node of 2M LLRs a_0 to a_(2M-1) passes
f(a_i, a_(i+M)) for i < M to its left child, then, with the left child's partial
sums s_i, g(a_i, a_(i+M), s_i) to its right child, and returns the partial sums
(s_i XOR t_i, t_i), where t is the right child's. A leaf decides one bit u_i.

All LLRs are 8-bit two's complement values in [-127, 127]:

* f(a, b) = sign(a) sign(b) min(abs(a), abs(b)), where the sign of 0 is positive;
* g(a, b, 0) = sat(b + a) and g(a, b, 1) = sat(b - a), saturated to [-127, 127].

The hard decision of a leaf LLR l is 1 when l < 0 and 0 otherwise. The penalty of
bit value v is abs(l) when v differs from the hard decision and 0 otherwise.

6.4 List decoding
-----------------

A job decodes with a list of L = 1, 2, 4 or 8 paths. Path slots are numbered 0 to
L - 1. Decoding starts with one live path in slot 0 with metric 0, an empty CRC
accumulator and the RNTI mask equal to the enabled RNTIs.

A frozen or known-zero bit is 0 on every live path, and its penalty is added to
the path's metric.

At an information bit, each live path p gives two candidates (p, 0) and (p, 1)
with metric M_p plus the penalty of the bit value. The candidates are ranked by
metric, then by parent slot, then by bit value, all ascending, and the first
min(L, 2 x live paths) of them survive. The survivor of rank r becomes the path
in slot r, with its parent's history, metric and mask and its own bit. At L = 1
this is the SC decision function with ties to zero.

A path's metric is the sum of its penalties. It cannot exceed 512 x 127 =
65,024, so the 16-bit metric of the hit record is exact.

6.5 CRC check
-------------

Each path keeps the CRC parity of the payload bits it has decided so far and an
RNTI mask. When the bit at an information position is parity bit p_r, each
candidate's mask is its parent's mask less every RNTI whose expected value of p_r
differs from the candidate's bit. The expected value is the parity of the path's
payload bits, of the 24 leading ones and, for r of 8 and above, of the RNTI.

A candidate whose mask is empty has failed. Failed candidates are ranked like any
other, and a path descended from a failed path stays failed. Two RNTIs that
disagree on a bit therefore continue on different children.

6.6 Early exit and selection
----------------------------

After the sort at an information bit, let m be the smallest metric of the
surviving paths, failed or not. Unless EE_DIS is set, decoding stops after the
first sort at which every surviving path has failed, or at which the metric
limit T (descriptor word 3 bits [31:16]) is not 0 and m is above T. Known-zero
bits are not information bits for this rule. EARLY_EXIT is then set in the
result and ENG_EARLY counts the job. This also holds when the sort is at the
last information bit, where no bit is left to skip.

After the last bit the unfailed path with the smallest metric is selected, the
lowest slot on a tie. The job is a hit when it did not stop early, such a path
exists and, for T other than 0, the path's metric is at or below T. The hit
reports the lowest RNTI index in the path's mask and the payload bits a_0 to
a_(A-1). A path's metric never falls and a failed path stays failed, so a job
that stops early would not have been a hit with EE_DIS set either. EE_DIS
therefore changes only the decode time, EARLY_EXIT and ENG_EARLY.

An engine counts a job in ENG_JOBS, and also in ENG_EARLY when the decode
stopped early, in the cycle in which the search unit takes the job's result.
The search unit takes one result a cycle, from the engines in turn. A job whose
LLR read failed is not decoded. The engine to which it was given returns an
LLR error for it and counts it in ENG_JOBS. A result that an engine still holds
in the first cycle of an abort of its ring is marked aborted, taken and
discarded by the search unit (section 5.7), and counted in neither counter,
also when its decode had finished. For a decode that ends
close to the ABORT write, whether the result is taken first depends on engine
timing, so whether it is counted is free.

ENG_BUSY counts the cycles in which the engine decodes. The decode time of a job
is not specified, so the value of ENG_BUSY is free at the ports, and so is its
split between the engines. It grows only while a decode runs, and a job whose
LLR read failed adds no cycle to it.

After an LLR read error in a search set, the jobs of the set that come after
the failing job in expansion order and were already dispatched when its result
reached the search unit are decoded, with early exit as set, and counted,
although their results are discarded (section 5.5). Later jobs of the set that
were not yet dispatched are neither dispatched nor counted. The sum of ENG_JOBS
over such a set is therefore at least the number of jobs up to and including
the failing one that are neither skipped nor duplicates, and at most the number
of jobs of the set that are neither skipped nor duplicates. Within these bounds
the sums of ENG_JOBS and ENG_EARLY over such a set depend on engine and bus
timing and are free.

The metric limit is a driver setting for an operating point. The LLR scale is
the factor from the channel LLR to the 6-bit input LLR before rounding. Three
points are defined in the table below.

===== ================================================== ========= ===============
Point Es/N0                                              LLR scale E
===== ================================================== ========= ===============
P1    1% block error of the fixed-point list-8 decoder   8         864
      without a limit, K 64 (A 40), E 864, N 512
      (``make accuracy``)
P2    P1 plus 3 dB                                       8         864
P3    6 dB                                               2         108, 216, 432
===== ================================================== ========= ===============

The prescribed limit of a point is the lowest that keeps every DCI that the
decoder finds there without a limit, with its payload and RNTI. It is searched
over lists of 1, 2, 4 and 8, over DCI sizes A of 12, 20, 40, 64, 100 and 140
wherever K is at most E, at every E of the point, with 3,000 frames for each
size, E and list size (``make accuracy``). The settings are given in the table
below for each rule (section 6.8), where Sizes counts the (A, E) pairs and
DCIs found counts the decodes that the rule finds without a limit over every
list size. The points themselves (Es/N0 and LLR scale) are those of the bitwise
rule.

.. include:: early_exit_settings.rst

A limit keeps detection only near the point it was set for. The table below
gives the Es/N0 of 1% block error at N 512, E 864 and list 8, and the gap to the
floating-point list-8 decoder, with 3,000 frames for each Es/N0 and curve
(``make accuracy``). Each setting is run with early exit on and at its own LLR
scale, and the target is a gap of at most 0.3 dB. With the P3 limit, set at
6 dB, the block error stays at 100% over the swept range (-11.50 to -9.00 dB
for K 64, -8.00 to -5.50 dB for K 164) under both rules, which is a known issue.

===================================== ================== ==================
Decoder                               K 64 (A 40)        K 164 (A 140)
===================================== ================== ==================
Floating point                        -10.40 dB          -5.95 dB
Bitwise rule, early exit off          -10.35 dB, +0.05   -5.75 dB, +0.20
Bitwise rule, P1 limit 1,098          -10.35 dB, +0.05   -5.75 dB, +0.20
Bitwise rule, P2 limit 1,162          -10.35 dB, +0.05   -5.75 dB, +0.20
Bitwise rule, P3 limit 40             not reached        not reached
Fast rule, early exit off             -10.37 dB, +0.03   -5.94 dB, +0.01
Fast rule, P1 limit 1,098             -10.37 dB, +0.03   -5.94 dB, +0.01
Fast rule, P2 limit 1,162             -10.37 dB, +0.03   -5.94 dB, +0.01
Fast rule, P3 limit 40                not reached        not reached
===================================== ================== ==================

Over the same frames, with early exit off and at the P1 and P2 limits, the hit
record differs between the two rules in 62 of 33,000 frames (0.19%) at K 64
and in 124 of 33,000 (0.38%) at K 164, and in none at the P3 limit (``make
accuracy``).

The target for noise-only candidates (section 5.6), a mean decode time of at
most 70% of the full decode, is judged at each point with its prescribed
limit, at list 8 and A 40, on the engine, under the fast rule by the tests
perf_noise_fast_p1, perf_noise_fast_p2 and perf_noise_fast_p3 and under the
bitwise rule by perf_noise_p1, perf_noise_p2 and perf_noise_p3 (``make
perf``). Each rule is measured against its own full decode. The model's
estimate from the stop bit and the engine schedule of the large build is given
in the table below, over 750 noise-only candidates for each E (``make
accuracy``).

===== ============ =============== =============== =============
Point Metric limit Decode time,    Decode time,    Decoded bits,
                   fast rule       bitwise rule    bitwise rule
===== ============ =============== =============== =============
P1    1,098        87.4%           87.2%           95.0%
P2    1,162        53.7%           70.8%           85.6%
P3    40           29.3%           36.2%           45.4%
===== ============ =============== =============== =============

The estimate misses the target at P1 under both rules and at P2 under the
bitwise rule, which are known issues.

The single limit was compared with other rules by ``make ee-study``, with
1,000 frames carrying a DCI and 250 noise-only frames for each point, size and
list size, under the fast rule. Each rule's parameters are the lowest that keep
every correct decode of the same frames, so the figures are in-sample and
favour the rules with more parameters. A shape fitted to a row (point, size and
list size) limits the smallest metric in each of 16 segments of the bit index
separately. The window rule limits the growth of the smallest metric over the
last 4, 8 or 16 sorts, the best of the three, and the last rule limits, by
segment, its growth since the first sort. The table below gives the mean
decode time of the noise-only candidates at list 8 and A 40 (E 864 at P1 and
P2, E 108, 216 and 432 at P3), as a fraction of the full decode of the fast
rule, estimated as above.

=========================================== ======== ======== ========
Early-exit rule                             P1       P2       P3
=========================================== ======== ======== ========
Every path failed (CRC exit) alone          87.8%    87.9%    82.0%
Single limit and CRC exit                   87.8%    53.4%    17.1%
Shape fitted to each row, CRC exit          87.3%    47.1%    17.1%
Growth over the best window and CRC exit    87.8%    52.1%    17.2%
Growth since the first sort and CRC exit    87.7%    39.0%    19.9%
=========================================== ======== ======== ========

No studied rule reaches 70% of the full decode at P1. The best figure there is
87.3%, from a shape fitted to the frames it is measured on (``make
ee-study``).

6.7 PBCH
--------

A PBCH job decodes K = 56 bits from E = 864 LLRs with N = 512 and repetition
(section 6.1 with A = A' = 32). The bits c are the 32 payload bits a_0 to a_31
followed by the 24 parity bits of CRC24C computed over a_0 to a_31 alone,
without leading ones and without an RNTI. The input-bit interleaver is used
(I_IL = 1). Decoding, early exit and selection follow sections 6.3 to 6.6 with
a single RNTI whose value is 0, so that the CRC check does not depend on an
RNTI.

The decoded bits a_0 to a_31 are the bits a' of 38.212 clause 7.1.2 after its
scrambling. The block removes the scrambling with c_init = N_ID and
M = 29 for L_max of 4 or 8 and M = 26 for L_max of 64, taking v from the 2nd
and 3rd least significant bits of the SFN, which are not scrambled. It then
removes the interleaving of 38.212 clause 7.1.1 and reports a-bar_0 to a-bar_31
in the result record (section 4.5).

6.8 Fast decoding
-----------------

Unless FAST_DIS (descriptor word 3 bit 13) is set, a search-set or PBCH job is
decoded by the fast rule of this section, which decodes some nodes of the code
tree whole instead of leaf by leaf. With FAST_DIS set the job follows sections
6.3 to 6.6 alone, the bitwise rule. Every hit record and PBCH result of such a
job without escalation (START_LIST 0, or a start list at or above the list
size, section 8.1) equals that of release 1.0 bit for bit. A job with
escalation decodes each attempt by the bitwise rule, and its records carry
LIST and can hold the result of the attempt at the start list (section 8.4).
Both builds give the same results under either rule.

A node of stage m holds the 2^m leaves u_(jM) to u_(jM+M-1), M = 2^m, and its
LLRs a_0 to a_(M-1) are those that section 6.3 passes to it. Its type follows
from the roles of its leaves, with known-zero bits taken as frozen, as listed
in the table below.

============== ============================================= ==================
Type           Roles of the leaves                           Stages
============== ============================================= ==================
Rate-0         all frozen                                    1 to 4
Repetition     all frozen but the last                       1 to 4
Rate-1         all information                               1 to 4
SPC            the first frozen, the rest information        2 to 4
============== ============================================= ==================

A node of two leaves with roles (frozen, information) is a repetition node.
The walk of section 6.3 stops at the first node on its way down that is
decoded whole. That is a node of at most 16 leaves whose type is rate-0 or,
at L of 2 and above, repetition, rate-1 or SPC. Every other node is walked
as in section 6.3 and its leaves are decided as in section 6.4. The largest
node is that of 16 leaves in both builds, so that they give the same results,
and 16 LLRs of every path are held beside the f/g elements in both builds.

At L = 1 only rate-0 nodes are decoded whole, so that every decision equals the
SC decision function with ties to zero (section 6.4). The other types can
decide differently there. A repetition node decided by the sign of the exact
sum of its LLRs differs from SC, which sums with saturation at every stage
(a_0 to a_3 of -64, 127, -64 and 0 sum to -1, where SC forms 0 and decides 0).
An SPC node enforces its parity, and a rate-1 node holding a zero LLR decides
it otherwise than f does.

Let h_j be the hard decision of a_j (1 when a_j < 0). The penalty of a node
value x_0 to x_(M-1) is the sum of abs(a_j) over the positions j at which x_j
differs from h_j. It is formed exactly, without saturation, and is at most
16 x 127 = 2,032. The least reliable positions q_1, q_2, ... of a path are
its node's positions ordered by abs(a_j), then by j, both ascending. A node
is decoded in steps, as listed below, where the metric and the list are those
of section 6.4.

* Rate-0: x = 0 on every live path, and its penalty is added to the metric.
* Repetition: one split. Each live path gives the candidates x = 0 (keep) and
  x = all ones (flip), each with its penalty.
* Rate-1: x = h at no penalty, then S = min(L - 1, M) splits. At split t each
  live path gives the candidates keep, its x unchanged, and flip, its x with
  bit q_t inverted and abs(a_(q_t)) added.
* SPC: x = h, and when the parity of h is odd, bit q_1 of x is inverted and
  abs(a_(q_1)) is added, without a sort. Then min(L, M) - 1 splits follow, for
  t from 2 to min(L, M). At split t each live path gives keep and flip, its x
  with bits q_1 and q_t inverted, at abs(a_(q_t)) plus abs(a_(q_1)) when x_(q_1)
  equals h_(q_1) before the split and minus abs(a_(q_1)) when it differs. An
  SPC node thus takes min(L, M) steps. The flip never costs less than the keep.

At a split the candidates are ranked as in section 6.4, with keep in place of
bit value 0 and flip in place of bit value 1: by metric, then parent slot,
then keep before flip. The first min(L, 2 x live paths) survive, and the
survivor of rank r becomes the path in slot r with its parent's history,
metric, RNTI mask and node value. A survivor keeps the positions q of the path
that entered the node, computed once from that path's LLRs, however many
splits lie between.

After the last step of a node, each path's node bits are u = x G_M (section
6.3), and u_(jM+i) = u_i. Frozen and known-zero bits of a decoded node are 0 by
construction. The information bits of the node are then applied to the path's
CRC state and RNTI mask by the rules of section 6.5, in increasing index order.
Because failed candidates are ranked like any other, checking a node's parity
bits after its splits leaves the same survivors as checking them bit by bit.

Early exit follows section 6.6, tested after every sort at an information bit
that is decoded leaf by leaf and after every repetition, rate-1 and SPC node,
once the node's bits are applied, with m the smallest metric of the surviving
paths. A path's metric is the sum of its leaf and node penalties. It cannot
exceed 512 x 127 = 65,024 either.

The node penalties are sums of unsaturated LLRs, so a path's metric under the
fast rule can exceed its metric under the bitwise rule (a rate-0 node of two
LLRs of -100 costs 200, where the bitwise rule's leaves cost 127). The
prescribed metric limits of section 6.6 are therefore found for each rule, by
the same search (``make accuracy``), and listed in the table of that section.
The search gives the same limits under both rules at P1, P2 and P3.

7. Encode path
==============

7.1 Code blocks
---------------

A UCI job encodes A payload bits into E coded bits by 38.212 clauses 6.3.1.2 to
6.3.1.5. The payload is split into C = 2 code blocks when A is at least 1,013,
or A is at least 360 and E is at least 1,088, and forms one block otherwise.
With two blocks, A' = 2 ceil(A / 2), a zero filler bit is placed ahead of a_0
when A is odd, and each block carries A' / 2 bits. The CRC length L is 6 when A
is 19 or below (CRC6) and 11 otherwise (CRC11), and each block is followed by
its own CRC, computed over the block's bits with no leading ones. Each block
has K_r = A' / C + L bits and E_r = floor(E / C) output bits.

For A from 12 to 19 the block has n_PC = 3 parity-check bits, of which
n_PC^wm = 1 is placed by row weight when E_r - K_r + 3 is above 192 and
n_PC^wm = 0 otherwise. For A of 20 and above, n_PC = 0.

7.2 Polar code
--------------

Each block is encoded by 38.212 clause 5.3.1 with n_max = 10 and I_IL = 0, so
that N is from 32 to 1,024 and the bits c_0 to c_(K_r - 1) occupy the
information positions in increasing index order. N and the rate-matching mode
follow section 6.1 with K = K_r, the parity-check bits excluded, and
n_max = 10. The parity-check positions and values follow 38.212 clause 5.3.1.2,
with the five-bit cyclic register. The code word is d = u G_N as in
section 6.3.

7.3 Rate matching and output
----------------------------

The code word passes through the sub-block interleaver and the bit selection of
38.212 clauses 5.4.1.1 and 5.4.1.2, giving E_r bits, and then through the
coded-bit interleaver of clause 5.4.1.3, which is always applied (I_BIL = 1).
The output g is the E_r bits of block 0 followed by the E_r bits of block 1.
When C = 2 and E is odd, the last bit g_(E-1) is 0.

The coded-bit interleaver writes the E_r bits row by row into the smallest
triangle of T rows, row i holding T - i columns, with T (T + 1) / 2 at least
E_r, and reads them column by column, skipping the unused places. Its store is
32 one-bit banks of 512 bits, with bit (row, column) in bank (row + column)
mod 32 at address 4 row + floor(column / 32). The store holds every bit of an
unsegmented block up to E = 8,192 (T = 128). A bank of 256 bits would not do,
because bank (row + column) mod 32 receives whole diagonals, and at E = 8,128
(T = 127) bank 30 receives 31 + 63 + 95 + 127 = 316 bits.

7.4 Encode time
---------------

The encoder takes one payload read, one construction per block and the coded-bit
writes. The whole payload is read before the first block starts, and the
encoder overlaps the next block's fetch from its payload store, CRC,
construction and transform with the drain of the previous block. With an idle
construction unit, read data L_r cycles after the request and write responses
L_w cycles after the last beat, a job takes about

  7 + max(T_c, F) + (C - 1) (T_c + 3) + 6 + 2 N / 32 + C (W + R + 3) + L_w + 15

cycles from its descriptor to its completion. F = L_r + ceil(A / 128) + 13 is the
payload fetch and CRC, T_c is the construction of one block (19 cycles at
N = 128, 127 at N = 1,024), and W and R are the row writes and column reads of
the coded-bit interleaver. With T rows and E_r bits, W is the sum over the rows
holding bits of ceil(b_i / 32), where row i holds b_i = min(T - i, bits not yet
written) bits, and R is the sum over the T columns of ceil(c_j / 32), where c_j
is the number of rows that reach column j. W and R are each about
E_r / 32 + T / 2 for T above 32 and about T otherwise. Back to back, jobs
complete every max(C (T_c + 3), F + N / 32 + 7, C (W + R + 3)) cycles. A
construction for the encoder waits for the construction in progress and at most
one more decode construction, which adds up to 220 cycles. One payload store
serves the encoder, so back-to-back small jobs complete about every 30 cycles
(A = 20, E = 100). A two-block job whose payload read fails completes after
the construction of its second block, with READ_ERR and no coded bit written.

8. Adaptive list escalation
===========================

Escalation is specified in this revision and not built, so the block ignores
the start-list field, writes the list-size field of every record as 0 and
answers the ENG_RETRY addresses as unmapped.

A job with escalation is decoded first with a list smaller than its list size.
When that attempt fails its CRC, the engine decodes the job once more, from the
same slot, at the job's list size. Most candidates that carry a DCI pass at the
first attempt and cost only the splits of the small list, while the block error
stays close to that of the full list. This is the adaptive decoder of Li, Chen
and Liu ("An Adaptive Successive Cancellation List Decoder for Polar Codes with
Cyclic Redundancy Check", IEEE Communications Letters, 2012) in its two-step
form, applied to each job.

8.1 Start list
--------------

Search-set and PBCH descriptors carry the start list in word 3, beside the list
size code, at the position given in the table below.

====== ======== ==============================================================
Word   Bits     Field
====== ======== ==============================================================
3      [11:10]  START_LIST, start list code: 0 for none, 1, 2, 3 for start
                lists of 1, 2, 4
====== ======== ==============================================================

A job has escalation when its start list is below its list size. A code of 0,
which is the value that descriptors of release 1.1 hold, and a start list at
or above the list size give no escalation. Such a job is decoded once at its
list size, and every record it gives equals that of release 1.1 bit for bit.
No value of the field makes a descriptor complete with PARAM_ERR.

The start lists that escalate at each list size are listed in the table below.
They are the same in both builds and under both rules (section 6.8).

========== ==========================
List size  Start lists that escalate
========== ==========================
1          none
2          1
4          1, 2
8          1, 2, 4
========== ==========================

8.2 Attempts
------------

A job with escalation is decoded in at most two attempts. The first attempt
decodes at the start list and the second, the retry, at the job's list size.
No job is decoded a third time, and no list between the two is tried. Each
attempt follows sections 6.3 to 6.8 at its own list size and with its own
metric limit (section 8.3). Its rule (fast, or bitwise when FAST_DIS is set),
RNTIs, EE_DIS and every other field are those of the descriptor. An attempt at
list 1 follows the list-1 rule of section 6.8, so every decision equals the SC
decision function with ties to zero.

The first attempt is final when it gives a hit, and its result is then the
job's. Otherwise the retry condition of section 8.3 decides. A final first
attempt without a hit gives the job's result as it stands, with no hit. A
retried attempt's results are discarded whole. No hit, path, metric or
early-exit flag of it reaches a record, ENG_JOBS or ENG_EARLY.

Before the retry the engine restarts (section 8.6). The first cycle of the
restart, the cycle after the last step of the first attempt, is called cycle R
below. The retry starts from the state of a job start (section 6.4) and
decodes at the list size with the descriptor's limit, exactly as the job would
be decoded without escalation. The result of a retried job therefore equals
that of the same job without escalation in every field but LIST (section 8.4).
The job's EARLY_EXIT, and its count in ENG_EARLY, follow the attempt whose
result is the job's.

8.3 Retry condition
-------------------

The first attempt decodes with the limit T1 and the retry with the descriptor's
limit T. In this revision T1 equals T, and a T of 0 disables the limit in both
attempts. A smaller list can cross T at a sort where the full list would not.
The smallest metric of the smaller list can lie above or below that of the full
list at the same sort, so no value of T1 follows from the metrics alone, and
``make accuracy`` decides whether T1 = T keeps the accuracy target at the
first attempt (section 8.9). In the reference model it does at start list 2,
within 0.17 dB at the P1 and P2 limits, and it does not at start list 1, whose
curves at those limits never settle below 1% block error, because a list-1
first attempt that crosses T is final (``make accuracy``). A scaled T1 for
start list 1 was not studied, so the first attempt uses the descriptor's T and
start list 2 is the recommended setting.

The stop point of an attempt is the first point at which the early-exit test of
section 6.6 (after a sort, and under the fast rule also after a node, section
6.8) finds every surviving path failed, or finds the limit not 0 and m above
it. The stop point is found whether or not EE_DIS is set. The first attempt is
retried when it has a stop point at which every surviving path has failed and
the limit is 0 or m is not above it. Such a stop point can be a distributed CRC
bit at which every path fails or the last information bit, and in both cases no
path passes the CRC for any enabled RNTI.

Every other first attempt is final. An attempt whose m is above the limit at
its stop point is final, also when every path has failed there. An attempt
without a stop point has a path that passes the CRC, and it is final also when
that path's metric is above the limit and the job is therefore not a hit.

Under EE_DIS an attempt runs on past its stop point to its last bit, and the
retry is decided by its stop point all the same. A path's metric never falls
and a failed path stays failed, so the attempt ends without a hit in both
cases, and EE_DIS changes only the decode time, EARLY_EXIT and ENG_EARLY, as in
section 6.6. The choice of the attempt, and with it LIST and ENG_RETRY, never
depends on EE_DIS.

8.4 Records
-----------

Hit records and PBCH result records give the list size of the attempt that
produced them, at the positions listed in the table below.

======== ====== ======== =======================================================
Record   Word   Bits     Field
======== ====== ======== =======================================================
Hit      0      [15:12]  LIST, list size of the attempt that produced the
                         record (1, 2, 4 or 8), 0 for a job without escalation
PBCH     1      [15:12]  LIST, as for the hit record
======== ====== ======== =======================================================

LIST is 0 for every job without escalation, so its records stay those of
release 1.1. For a job with escalation LIST is the start list when the first
attempt was final and the list size after a retry. A PBCH record that is not a
hit carries LIST as well as EARLY_EXIT, and its other fields are zero as in
section 4.5. A duplicate job gives no record of its own (section 5.4), and the
record of the earlier job carries that job's LIST.

8.5 Counters
------------

Engine e has the counter below at 0x300 + 0x10 e, beside the counters of
section 3.1. It counts from reset and wraps at 2^32, as they do, and an access
to it for an engine that the build does not have completes with SLVERR.

====== ============= ====== =========== ==================================================
Offset Name          Access Reset       Fields
====== ============= ====== =========== ==================================================
+0x40  ENG_RETRY     RO     0x0         Restarts entered for a retry
====== ============= ====== =========== ==================================================

ENG_RETRY of engine 0 is at 0x340 and that of engine 1 at 0x350, addresses that
are unmapped in release 1.1. ENG_RETRY counts the restarts that the engine
enters, and it is incremented in cycle R of the job (section 8.2), the first
cycle of the restart. A read in the cycle of an increment returns the value
before it (section 3.2).

The engine counters count a job with escalation as listed in the table below.

=========== ====================================================================
Counter     Counts
=========== ====================================================================
ENG_BUSY    Every cycle of both attempts and of the restart between them
ENG_JOBS    The job once, when the search unit takes its result (section 6.6)
ENG_EARLY   The job once, when the attempt whose result is the job's stopped
            early
ENG_RETRY   The job once, in its cycle R, also when the retry does not run
            because an abort stops the job in that cycle
ENG_MOVED   As in section 5.6. A job that is decoding never moves, in either
            attempt
=========== ====================================================================

A job whose LLR read failed has no attempt and is not counted in ENG_RETRY.
The reference model gives the jobs that are retried, so the sum of ENG_RETRY
over the engines follows from it at the ports, and its split between the
engines is free. The cases below are the exceptions.

* After an LLR read error in a search set, the jobs of the set that come after
  the failing job in expansion order and were already dispatched when its
  result reached the search unit are decoded, retried by the same rule and
  counted (section 6.6). Over such a set the sum is at least the number of
  retried jobs before the failing one and at most the number of retried jobs
  of the whole set, and within these bounds it is free.
* A job of an aborted ring is counted when its cycle R is at or before the
  first cycle of the abort (section 5.7), and not counted otherwise. The decode
  time is free at the ports (section 6.6), so which of the ring's jobs reach
  cycle R is free as well. After an abort of a ring, the sum of ENG_RETRY over
  the engines is therefore the number of retried jobs of the other rings,
  exactly as the model gives it (within the bounds above after an LLR read
  error), plus from 0 up to the number of jobs that the model retries among
  the aborted ring's descriptors up to the RING_PROD value at the ABORT write.

8.6 Engine
----------

The slot holds the job's LLRs, roles and node types until its last attempt
ends, so a retry reads nothing from memory and needs no construction. The job's
LLR buffer and its construction store entry are freed as in section 5.6, at the
start of the first attempt at the latest, because a retry reads only the slot.
At the restart the controller goes back to the root at the list size, and the
pointer tables, path metrics, RNTI masks, CRC state and decided bits are cleared
as at a job start, with one live path in slot 0 (section 6.4). The restart
begins in cycle R (section 8.2) and takes a few cycles, and the decode time
stays free at the ports (section 6.6). At the restart the engine's predicted
rest is set from N and K, as at a job start (section 5.6), so it takes the
value that it took at the start of the first attempt and does not depend on
the list of either attempt. The move rule of section 5.6 reads it as before.

For a job with escalation the decode named in sections 5.6 and 6.6 runs from the
start of the first attempt to the end of the last. The job's result enters the
engine's result buffer and is offered to the search unit only when its last
attempt ends, and its slot is freed then. The job in the other slot starts
after that, by the rule of section 5.6. An LLR read error ends the job before
its first attempt, and the engine returns the LLR error as in section 6.6.

8.7 Meetings
------------

A retry meets other events with the outcomes listed in the table below.

=============================================== ==================================================
Meeting                                         Outcome
=============================================== ==================================================
Abort of the job's ring whose first cycle is    The attempt stops at once and the engine drops
before cycle R, during the first attempt        the job (section 5.7). No retry runs, ENG_RETRY
                                                does not count the job, and the job completes
                                                once by the rules of section 5.7
Abort of the job's ring whose first cycle is    The engine drops the job and the retry does not
cycle R                                         run. ENG_RETRY has counted the job in cycle R
                                                and keeps the count
Abort of the job's ring whose first cycle is    The restart or the retry stops at once and the
after cycle R, during the restart or the retry  engine drops the job. ENG_RETRY keeps its count,
                                                ENG_BUSY counts the cycles of both attempts and
                                                of the restart up to the drop, and ENG_JOBS and
                                                ENG_EARLY do not count the job
Abort of the job's ring while the engine holds  As in section 5.7. The result is marked aborted
the job's result                                and discarded, and ENG_RETRY keeps its count
Abort of the other decode ring during a retry   The retry runs on. A job of that ring in the
                                                other slot is dropped (section 5.7)
Job waiting in the other slot during a retry    The job does not start when the first attempt
                                                ends. It can move by the rule of section 5.6,
                                                which reads the predicted rest set from N and K
                                                at the restart (section 8.6), and otherwise
                                                starts after the last attempt ends. A move
                                                never changes a record
Result of an earlier job held in the engine's   The retry starts whatever the buffer holds,
result buffer                                   because the first attempt leaves no result. The
                                                job's one result enters the buffer after its
                                                last attempt, in the room that its start
                                                required (section 5.6)
Result of the other engine offered during a     Independent. Jobs retire in the order in which
retry                                           they entered the queue (section 5.6), so a
                                                retry changes no record or completion order
LLR read error of the job                       No attempt runs. The engine returns the LLR
                                                error, counted in ENG_JOBS only
LLR read error of an earlier job of the set     As in section 5.5. A job that comes after the
                                                failing job in expansion order and was already
                                                dispatched when the failing job's result reached
                                                the search unit runs its attempts and is
                                                counted, and its result is discarded
                                                (section 6.6)
Reset during either attempt or the restart      Every attempt, slot, buffer, store entry and
                                                counter is cleared as by any reset (section
                                                2.4), and ENG_RETRY reads 0
Start list or list size that differs between    Each job decodes by the fields of its own
consecutive jobs on one engine                  descriptor, which travel with the job into its
                                                slot. Nothing of one job's attempts reaches the
                                                next job, which starts from the state of
                                                section 6.4
Duplicate job (section 5.4)                     Never decoded, also when the earlier job was
                                                retried, and its result is the earlier job's. A
                                                retry is part of one job and not a second
                                                decode of its LLRs. It reads no LLR from memory,
                                                so the read checks of section 5.6 hold
EE_DIS set                                      The retry is decided at the stop point
                                                (section 8.3). Only the decode time, EARLY_EXIT
                                                and ENG_EARLY change
=============================================== ==================================================

8.8 Cycle budget
----------------

The cycles of a job that needs the retry are estimated by the plan in the table
below, for N 512, K 164, E 864 and list size 8 under the fast rule with early
exit disabled. The list-8 decode alone was measured by ``make perf``. The first
attempt and the sum are estimates from a walk of the code (12 repetition, 11
rate-1 and 12 SPC nodes, 119 sorts at list 8 against 35 at list 2, four cycles
a sort), and the restart adds a few cycles to the sum. ``make feed-model``
times the same decodes on the reference model's list-2 node walk with a
restart of one cycle. The figures of ``make perf`` will replace both once
escalation is built.

=============================================== ============= =============
Decode                                          Large build   Small build
=============================================== ============= =============
List 8 alone (``make perf``)                    743           1,063
First attempt at list 2 (estimate)              about 407     about 764
First attempt at list 2 (``make feed-model``)   407           727
Both attempts, list 2 then list 8 (estimate)    about 1,150   about 1,830
Both attempts (``make feed-model``)             1,151         1,791
Per-candidate limit                             1,800         2,200
=============================================== ============= =============

Under the fast rule a candidate that fails both attempts at start list 2 is
estimated inside the per-candidate limits of the requirements in both builds.
The plan gives no estimate for start lists 1 and 4, so ``make perf`` measures
them in both builds (section 8.9).

The cost of an attempt at list 1 is not yet known. Such an attempt walks every
node but rate-0 ones down to its leaves (section 6.8) and decides every
information bit at its leaf. ``make perf`` measures the budget of start list 1
in both builds. If a list-1 decision costs a sort loop, a candidate that fails
both attempts at start list 1 may miss the small build's limit of 2,200 cycles
(about 2,306 by the estimate of the design review), and a start list of 1 may
also cost hit candidates more cycles than it saves. Start list 2 is therefore
the recommended setting. At K 64 (A 40) a list-2 attempt saves only about 140
of some 440 cycles, about 68% of the list-8 decode (estimate), so the plan's
aim for hit candidates is tight there.

Escalation is supported under the bitwise rule too, at every start list and
list size. The sort loop takes the same cycles at every list size of 2 and
above (the design's figures of ``make perf``), so a bitwise attempt at start
list 2 or 4 takes about as long as the bitwise list-8 decode (1,588 cycles in
the large build and 1,908 in the small build, ``make perf``). A bitwise
candidate that fails both attempts therefore takes about twice the bitwise
list-8 decode, about 3,176 cycles in the large build and 3,816 in the small
build, above the per-candidate limits of 1,800 and 2,200. The per-candidate
limits are met only under the fast rule. This is a known miss of the design,
and the limits stay those of the requirements. A bitwise job without
escalation is decoded once at its list size and meets them (``make perf``).

8.9 Figures
-----------

``make accuracy`` and ``make perf`` report the figures listed in the table
below once escalation is built. The ``make accuracy`` figures have been run
on the reference model, and the README gives them. The ``make perf`` figures
have not been run, because escalation is not built. The targets are those of the requirements, except the aim for
hit candidates, which is the plan's. Every figure is taken at list size 8, and
all but the first under the fast rule. Hit candidates are the candidates that
carry a DCI, whether or not their job ends as a hit.

=============================================== ===================== ==================
Figure                                          Target                Make target
=============================================== ===================== ==================
Cycles of a candidate that fails both attempts, 1,800 large,          ``make perf``
N 512, K 164, list size 8, early exit           2,200 small
disabled, start lists 1, 2 and 4, each rule,
both builds
Mean decode cycles of hit candidates 1 dB above 75% of the list-8     ``make perf``
the list-8 1% block-error point of each K, at   decode at most, with
N 512, E 864, K 64 and K 164, start lists 1     the better start list
and 2 against list 8 without escalation         (the plan's aim)
Noise-only mean decode time over both attempts  70% at most           ``make perf``
against the full list-8 decode, A 40, start
lists 1 and 2, at P1, P2 and P3 with the E and
prescribed limit of each point (section 6.6)
Engines busy, the busy tests of section 5.6     92% (large build)     ``make perf``
with start list 2, both orders
Es/N0 of 1% block error, N 512, E 864, K 64,    0.3 dB at most from   ``make accuracy``
K 164, start lists 1 and 2, without a limit     the floating-point
(T = 0) and with EE_DIS clear at the P1 and P2  list-8 decoder
limits, T1 = T, gap to the floating-point
list-8 decoder
Share of frames that needed the retry at those  none                  ``make accuracy``
points
Mean count of checked paths per noise-only      none                  ``make accuracy``
candidate over both attempts, and the
false-alarm rate that follows, start lists 1
and 2 against list 8 without escalation
=============================================== ===================== ==================

Under the bitwise rule the cycles of a candidate that fails both attempts are
expected to miss both limits (section 8.8), which is a known miss of the
design. The accuracy runs without a limit are the early-exit-off runs of
section 6.6, with T = 0 in both attempts. The busy figure with escalation is
measured with start list 2. This manual gives no busy figure with escalation
until that run, and a miss of the busy target with it is listed as a known
issue. The noise-only target is already missed at P1 without escalation
(section 6.6), and the plan expects it to hold at P2 and P3 with escalation.

The checked paths of an attempt are the paths not failed and not above the
limit at its last information bit, and each of them is checked for every
enabled RNTI. A path above the limit gives no hit, so it is not counted. An
attempt that stopped before its last information bit checks none. ``make
accuracy`` counts the paths with EE_DIS set, under which every attempt reaches
its last information bit and the retry is the same (section 8.3), so its count
bounds the count with early exit on from above. A false pass has a
probability of about 2^-24 for each checked path and enabled RNTI, so a few
thousand noise-only candidates expect far less than one and would report 0
with or without escalation. ``make accuracy`` therefore reports the mean count
of checked paths and the rate that follows from it (that count times the
enabled RNTIs times 2^-24), not a count of false alarms. The requirements set
no target for it.
