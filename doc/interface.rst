==================================
Bayburt-HN Interface Specification
==================================

1 Design
========

Bayburt-HN is one home-node slice of a 64-core coherent mesh. Eight slices
interleave physical memory by 64-byte line, and a slice owns the lines whose
address bits [8:6] equal its 3-bit ``slice_id`` strap. The slice is the point of
coherence for its lines. It keeps a directory that covers all cached copies,
orders all requests to a line, detects conflicts between hardware transactions
and aborts the loser, and reads and writes memory through one AXI4 master.
Each directory entry carries a code that corrects a single-bit error and
detects a double-bit error (section 14.6).

Cores reach the slice over four credit-based mesh channels (REQ, RSP, SNP and
DAT). DMA agents reach the same lines through an AXI4 slave, and software
configures the slice through APB4. The block has one clock, nominally 533 MHz,
and one synchronous active-low reset.

The protocol is a MOESI-class message protocol of its own. A core caches a line
in M, E, S or I. The directory records I, S or E and never O, because an owner
that forwards dirty data also writes it back, so memory is clean whenever more
than one core holds a line.

2 Builds
========

Each size is a parameter of ``bhn_top``, and one RTL source serves all builds.
The large and small builds are shipped, and the proof build is used by the formal
proofs. The parameters of each build are listed below.

=============== ======= ======= ======= ================================================
Parameter       Large   Small   Proof   Meaning
=============== ======= ======= ======= ================================================
``NUM_CORES``   64      16      4       cores on the mesh, core numbers 0 to NUM_CORES-1
``SETS``        2048    1024    2       directory sets
``WAYS``        16      8       2       directory ways
``SHARER_FMT``  0       1       0 or 1  entry format (section 8.2)
``TRACKERS``    64      24      4       request trackers
``RQ_ENTRIES``  64      8       2       request queue entries (section 11)
``EVB_ENTRIES`` 8       4       2       eviction buffer entries
``WBB_LINES``   16      8       2       write-back buffer lines
``WOT_ENTRIES`` 32      16      2       write ordering table entries
``ACK_ENTRIES`` 16      8       2       ack table entries
``EVQ_ENTRIES`` 4       4       2       Evict queue entries
``DIR_BANKS``   8       4       1       directory banks
``DMA_ENTRIES`` 4       4       2       DMA transactions in progress (section 13)
=============== ======= ======= ======= ================================================

The physical address is 48 bits wide. The fields of an address are given below,
with ``SET_W`` = log2(SETS).

================ ======================= ===================================
Field            Bits                    Width (large, small, proof)
================ ======================= ===================================
Byte in line     [5:0]                   6
Slice            [8:6]                   3
Set              [9 +: SET_W]            11, 10, 1
Tag              [47 : 9+SET_W]          28, 29, 38
Line address     [47:6]                  42
================ ======================= ===================================

3 Ports
=======

The port list is the same in all builds. Flit widths do not depend on the
parameters, and target vectors are always 64 bits wide with the bits from
NUM_CORES upward zero. The ports of ``bhn_top`` are listed below.

======================== ===== ======= =============================================
Port                     Dir   Width   Description
======================== ===== ======= =============================================
``clk``                  in    1       block clock
``rst_n``                in    1       synchronous reset, active low
``slice_id``             in    3       slice strap, static while out of reset
``s_req_valid``          in    1       REQ flit from the mesh
``s_req_flit``           in    68      REQ flit
``s_req_credit``         out   1       one pulse returns one REQ buffer slot
``s_rsp_valid``          in    1       RSP flit from the mesh
``s_rsp_flit``           in    80      RSP flit
``s_rsp_credit``         out   1       one pulse returns one RSP buffer slot
``s_dat_valid``          in    1       DAT flit from the mesh
``s_dat_flit``           in    278     DAT flit
``s_dat_credit``         out   1       one pulse returns one DAT buffer slot
``m_snp_valid``          out   1       SNP flit to the mesh
``m_snp_flit``           out   143     SNP flit
``m_snp_credit``         in    1       one pulse gives one SNP credit
``m_rsp_valid``          out   1       RSP flit to the mesh
``m_rsp_flit``           out   80      RSP flit
``m_rsp_credit``         in    1       one pulse gives one RSP credit
``m_dat_valid``          out   1       DAT flit to the mesh
``m_dat_flit``           out   278     DAT flit
``m_dat_credit``         in    1       one pulse gives one DAT credit
``m_axi_aw*``            out   \-      AXI4 write address: id 8, addr 48, len 8,
                                       size 3, burst 2, lock 1, cache 4, prot 3,
                                       qos 4, valid (``awready`` in)
``m_axi_w*``             out   \-      write data: data 256, strb 32, last, valid
                                       (``wready`` in)
``m_axi_b*``             in    \-      write response: id 8, resp 2, valid
                                       (``bready`` out)
``m_axi_ar*``            out   \-      read address, fields as ``m_axi_aw*``
                                       (``arready`` in)
``m_axi_r*``             in    \-      read data: id 8, data 256, resp 2, last,
                                       valid (``rready`` out)
``s_axi_*``              \-    \-      AXI4 DMA slave, the same five channels and
                                       widths with the directions reversed
``s_apb_psel``           in    1       APB4 select
``s_apb_penable``        in    1       APB4 enable
``s_apb_pwrite``         in    1       APB4 write
``s_apb_paddr``          in    12      register byte address
``s_apb_pwdata``         in    32      write data
``s_apb_pstrb``          in    4       write byte strobes
``s_apb_pprot``          in    3       protection type, ignored
``s_apb_prdata``         out   32      read data
``s_apb_pready``         out   1       transfer done
``s_apb_pslverr``        out   1       transfer error
``irq``                  out   1       interrupt, level, active high
======================== ===== ======= =============================================

Every mesh, AXI and APB port meets a register of a neighbour that is clocked
from the same clock tree as the block. The delays of a link are therefore
counted from the arrival of the clock at the block's registers, with a clock
period of 1,875 ps (533 MHz). The two ends of a link keep one hold budget of
93.75 ps, 5 percent of the period. A driving side changes its pin no earlier
than that after the edge, and a receiving side counts on exactly that and meets
the hold time of its own register inside its own block. For setup, the
neighbour's side of a port takes at most 40 percent of the period, wire
included, and the block's side takes the rest. The delays that each side must
provide are listed below, from the clock edge to the pin for a driving side and
from the pin to the register, setup included, for a receiving side.

=============================== ================= =================
Port side                       Minimum           Maximum
=============================== ================= =================
Input, driving neighbour        93.75 ps (5 %)    750 ps (40 %)
Input, receiving block          \-                1,125 ps (60 %)
Output, driving block           93.75 ps (5 %)    1,125 ps (60 %)
Output, receiving neighbour     \-                750 ps (40 %)
=============================== ================= =================

The block's own timing checks add a clock uncertainty of 50 ps for setup and
10 ps for hold, and take each input as driven by a two-times buffer and each
output as loaded with 4 fF. ``rst_n`` must meet the same input delays, which the
block checks once its reset net is buffered. ``slice_id`` is a strap that is
static while the slice is out of reset, so it has no delay to meet.

4 Reset and initialization
==========================

4.1 Reset
---------

The block has one clock domain and one reset, so a reset always covers the whole
slice. A reset discards all requests, transactions, snoops and writes in progress,
including write-back data not yet accepted by memory. The mesh, the memory
controller and the DMA master must therefore be reset together with the slice.

While ``rst_n`` is low the slice accepts no transfer on any port. It drives
all valid and credit outputs low, drives all ready outputs low
(``m_axi_bready``, ``m_axi_rready``, ``s_axi_awready``, ``s_axi_wready``,
``s_axi_arready`` and ``s_apb_pready``), and holds ``irq`` low. Flits presented
on ``s_req``, ``s_rsp`` or ``s_dat`` during reset are ignored.

Control registers take their reset values at each rising edge at which
``rst_n`` is low, and the register fields reset to the values of section 15.
Cycle 0 is the clock period that begins at the first rising edge at which
``rst_n`` is sampled high, so a registered output can first change at the start
of cycle 0.

4.2 Initialization
------------------

After reset the slice writes all directory entries to I and all pseudo-LRU rows
to their initial value. The check bits of an all-zero entry are zero, so these
writes leave every entry with correct check bits. It writes one row of each
directory bank and one pseudo-LRU row per cycle, so initialization takes
``INIT_ROWS`` cycles, where ``INIT_ROWS`` is the larger of SETS/DIR_BANKS and
the number of pseudo-LRU rows. A pseudo-LRU row is 64 bits wide and holds the
WAYS-1 tree bits of a power-of-two number of sets, the largest that fits in the
row and is at most SETS/2, so there are at least two rows. The row counts of
each build are listed below.

======= ================ ========================= ================= ===========
Build   SETS/DIR_BANKS   Sets per pseudo-LRU row   Pseudo-LRU rows   INIT_ROWS
======= ================ ========================= ================= ===========
Large   256              4                         512               512
Small   256              8                         128               256
Proof   2                1                         2                 2
======= ================ ========================= ================= ===========

STATUS.init_done is set at most 4 cycles after the last row is written. Until
init_done is set the slice returns no REQ credit and holds ``s_axi_awready``
and ``s_axi_arready`` low. Everything else works from cycle 0.

4.3 The first cycles after reset
--------------------------------

The behaviour of each port in the first cycles after reset is listed below.

================== ===============================================================
Port               From cycle 0
================== ===============================================================
``s_rsp_credit``   high in cycles 0 to 3, one pulse per RSP buffer slot
                   (section 5.1), so the mesh can send RSP flits from cycle 1
``s_dat_credit``   high in cycles 0 to 3, one pulse per DAT buffer slot
``s_req_credit``   low until init_done, then high in consecutive cycles, one
                   pulse per REQ buffer slot
``m_*_valid``      low until the mesh has given a credit on that channel,
                   because the transmit credit counters start at zero
``m_axi_*``        ``arvalid``, ``awvalid`` and ``wvalid`` low. ``rready`` and
                   ``bready`` may be high.
``s_axi_*``        ``bvalid`` and ``rvalid`` low. ``awready`` and ``arready`` low
                   until init_done.
APB                served. An access whose setup phase is in cycle 0 completes
                   in cycle 1 with no wait state.
``irq``            low, because IRQ_ENABLE resets to zero
================== ===============================================================

5 Mesh channels
===============

5.1 Credits
-----------

All four channels are credit based, and none has a ready signal. A sender
transfers a flit by asserting valid for one cycle, and only while it holds a
credit for that channel. At most one flit per channel crosses in a cycle.

On the receive side (REQ, RSP and DAT into the slice) the slice holds 8 REQ,
4 RSP and 4 DAT buffer slots. It returns one credit pulse each time a flit leaves
a receive buffer, after the initial credits of section 4.3.

On the transmit side (SNP, RSP and DAT out of the slice) the slice counts the
credit pulses it receives and spends one per flit sent. A credit that arrives in
a cycle can be spent from the next cycle. A counter holds at most 31 credits, so
the mesh must not give more than 31 credits on one channel.

RSP and DAT are always sunk. The slice accepts inbound RSP and DAT flits at one
per cycle on each channel without regard to the state of REQ or SNP, so these
channels cannot be blocked by requests.

A DAT flit normally leaves its receive slot in the cycle after it arrives.
While a far atomic or a DMA write stores its result, the slice can keep DAT
flits in their slots for one cycle at a time, at most two cycles for each such
operation, and returns each credit when its flit leaves. This wait is bounded
and does not depend on REQ or SNP, so DAT is still always sunk. A sender that
keeps every credit in use sees the wait only as later credit returns.

A flit sent without a credit overflows the buffer, which is a protocol error of
the mesh. The slice behaviour after it is undefined.

5.2 Ordering
------------

Flits on one channel from one source to one destination arrive in the order
they were sent. No order holds between channels, or between different sources.
The slice relies on this rule for the order of TxBegin, Commit, Abort and
requests from one core on REQ, and for a RetryAck reaching its core before the
CreditGrant that answers it on RSP.

6 Flit formats
==============

6.1 Field encodings
-------------------

Each flit carries an opcode in its low bits. A ``node`` field holds a core
number, and a ``tag`` field holds an 8-bit tag. The shared encodings are listed
below.

========== ======= =================================================================
Encoding   Value   Meaning
========== ======= =================================================================
status     0       OK
status     1       FAIL. The request had no effect, or a Commit was aborted.
status     2       ERR. The request was malformed, or memory data had a read error.
status     3       NOTSUP. The request type is not supported by this build.
state      0       I
state      1       S
state      2       E
state      3       reserved
========== ======= =================================================================

A home tag names the slice resource that a snoop belongs to. Tags 0 to
TRACKERS-1 name trackers, and tags 128 to 128+EVB_ENTRIES-1 name eviction buffer
entries. A dbid is the tag that the slice gives a core for its write data, and it
is always a tracker number.

6.2 REQ flit
------------

A REQ flit is 68 bits wide. Its fields are listed below.

=========== ======== ======================================================================
Field       Bits     Meaning
=========== ======== ======================================================================
op          [4:0]    opcode (section 7.1)
src         [10:5]   requesting core
tag         [18:11]  the requester's tag, returned in each response to the request
addr        [66:19]  byte address, or for TxBegin and Abort the fields of section 7.1
granted     [67]     1 when the request uses a credit grant (section 11)
=========== ======== ======================================================================

6.3 RSP flit
------------

An RSP flit is 80 bits wide and is used in both directions. Its fields are
listed below.

=========== ======== ======================================================================
Field       Bits     Meaning
=========== ======== ======================================================================
op          [3:0]    opcode (section 7.2 outbound, 7.4 inbound)
node        [9:4]    destination core of an outbound flit, sending core of an inbound flit
tag         [17:10]  requester tag, or the home tag in a SnpResp
status      [19:18]  status of an outbound flit, zero from cores
state       [21:20]  state granted by Comp, or state left after a snoop in a SnpResp
fwd         [22]     set in a SnpResp when the responder sent CompData to the requester
dirty       [23]     set in a SnpResp when the responder also sends the line to the slice
addr        [71:24]  address of the request or snoop
dbid        [79:72]  tag for the write data, in a CompDBID
=========== ======== ======================================================================

6.4 SNP flit
------------

An SNP flit is 143 bits wide and is multicast to all cores named in its target
vector. Its fields are listed below.

=========== ========== ====================================================================
Field       Bits       Meaning
=========== ========== ====================================================================
op          [2:0]      opcode (section 7.3)
tgt         [66:3]     target vector, bit n names core n
tag         [74:67]    home tag, zero for Abort
rq_node     [80:75]    requester that receives CompData in a forward, otherwise zero
rq_tag      [88:81]    requester tag for CompData in a forward, otherwise zero
addr        [136:89]   line address in [47:6], bits [5:0] carry no meaning. Zero for Abort.
cause       [140:137]  cause code of an Abort (section 9.6), otherwise zero
epoch       [142:141]  transaction epoch that an Abort kills, otherwise zero
=========== ========== ====================================================================

6.5 DAT flit
------------

A DAT flit is 278 bits wide and carries one 256-bit beat. A line is always sent
as two beats, beat 0 holding bytes 0 to 31 and beat 1 bytes 32 to 63, and a
sender sends beat 0 before beat 1. Byte k of a beat is ``data[8k+7:8k]``. The
fields are listed below.

=========== ========== ====================================================================
Field       Bits       Meaning
=========== ========== ====================================================================
op          [2:0]      opcode (section 7.5)
node        [8:3]      requester in CompData, sending core in WriteData and SnpData
tag         [16:9]     requester tag in CompData, dbid in WriteData, home tag in SnpData
beat        [17]       beat number
status      [19:18]    status of a CompData, OK or ERR for data with a memory read error
state       [21:20]    state granted by a CompData, otherwise zero
data        [277:22]   beat data
=========== ========== ====================================================================

7 Messages
==========

7.1 Requests
------------

Cores send requests on REQ. A request that names a line must address a line of
this slice. The requests are listed below with the state in which a core may
send them.

========= =================== ============================ ========================================
Opcode    Name                Core holds the line          Answer
========= =================== ============================ ========================================
0x00      ReadShared          I                            CompData S or E, then CompAck
0x01      ReadUnique          I                            CompData E, then CompAck
0x02      Upgrade             S                            Comp OK state E, then CompAck,
                                                           or Comp FAIL
0x03      WriteBack           M                            CompDBID, then WriteData,
                                                           or Comp OK
0x04      WriteClean          M                            CompDBID, then WriteData,
                                                           or Comp OK
0x05      Evict               S or E, dropped when the     Comp OK
                              Evict is sent
0x06      TxReadShared        I                            CompData S or E, then CompAck,
                                                           or Comp FAIL
0x07      TxReadUnique        I                            CompData E, then CompAck,
                                                           or Comp FAIL
0x08      TxRegRead           S, E or M                    Comp OK, then CompAck, or Comp FAIL
0x09      TxRegWrite          S or E (never M)             Comp OK state E, then CompAck,
                                                           or Comp FAIL
0x0A      AtomicSwap          any                          CompDBID, then WriteData, then
                                                           CompData with the old value,
                                                           or Comp FAIL
0x0B      AtomicCas           any                          as AtomicSwap
0x0C      AtomicAdd           any                          as AtomicSwap
0x0D      AtomicAnd           any                          as AtomicSwap
0x0E      AtomicOr            any                          as AtomicSwap
0x0F      AtomicXor           any                          as AtomicSwap
0x10      TxBegin             no line                      Comp OK when recorded
0x11      Commit              no line                      Comp OK (committed) or FAIL (aborted)
0x12      Abort               no line                      Comp OK
0x13      CreditReturn        no line                      none
0x14-0x1F reserved                                         Comp ERR (section 14)
========= =================== ============================ ========================================

ReadShared and ReadUnique read a line for sharing and for writing.
TxReadShared and TxReadUnique are their transactional forms, and they register
the first speculative read or write of the line by the core's transaction.
TxRegRead and TxRegWrite register the first speculative read or write of a line
that the core already holds. Upgrade turns an S copy into E.

WriteBack returns a dirty line and drops it. WriteClean writes a dirty line to
memory and keeps it as E clean. The slice sends CompDBID only when its lookup
finds the sender still the owner. Otherwise it answers Comp OK, and the core
drops the line (WriteBack) or keeps what it has, which is S or I after a snoop
(WriteClean).

Evict reports that a clean line has been dropped. It needs no place (section
11), so it is never retried.

TxBegin carries the core's 32-bit start timestamp in addr[31:0], and addr[47:32]
is ignored. Commit carries no address, and a core Abort carries only its cause,
in addr[3:0]. CreditReturn gives back one credit grant that the core no longer
needs (section 11), and its tag, addr and granted fields are ignored.

7.2 Responses from the slice
----------------------------

The slice answers requests on RSP with the opcodes below. An outbound RSP flit
carries the destination core in node, the request tag in tag and the request
address in addr. A CreditGrant has tag and addr zero, and the Comp that answers
TxBegin, Commit or Abort has addr zero.

======= ============ ===================================================================
Opcode  Name         Use
======= ============ ===================================================================
0x0     Comp         completion with a status. State is E for a granted Upgrade or
                     TxRegWrite and I otherwise.
0x1     CompDBID     the slice has reserved room for write data. dbid is the tag that
                     the WriteData beats must carry. Status OK.
0x2     RetryAck     no place was free, so the request was not taken and the core
                     is owed a CreditGrant (section 11)
0x3     CreditGrant  one place is reserved for the core
======= ============ ===================================================================

7.3 Snoops and Abort
--------------------

The slice sends snoops and Aborts on SNP with the opcodes below. A core answers
each snoop with one SnpResp and each Abort with one AbortAck, and section 8.4
gives its actions.

======= ============= ======================================================================
Opcode  Name          Use
======= ============= ======================================================================
0x0     SnpInv        invalidate the line, and send it to the slice if it is dirty
0x1     SnpFwdShared  the owner forwards the line to rq_node in S and keeps it in S
0x2     SnpFwdUnique  the owner forwards the line to rq_node in E and drops it
0x3     Abort         abort the transaction of the given epoch (section 9.6)
======= ============= ======================================================================

An Abort names one or more cores in its target vector, and each named core is
aborted in the epoch and with the cause that the flit carries. The slice
multicasts an Abort only to cores that share the epoch and the cause.

7.4 Responses from cores
------------------------

Cores send the RSP opcodes below. Any other inbound RSP opcode is unexpected
(section 14.2).

======= ============ ===================================================================
Opcode  Name         Fields
======= ============ ===================================================================
0x8     SnpResp      node is the responder, tag the home tag of the snoop, state I or S
                     after the snoop, fwd and dirty as in section 6.3, addr the snoop
                     address
0x9     CompAck      node is the core, tag the request tag, addr the request address.
                     The slice matches node and addr[47:6].
0xA     AbortAck     node is the core. The other fields are zero.
======= ============ ===================================================================

A CompAck can reach the slice before the snoop responses of the same request,
because a forwarding owner sends CompData and SnpResp on different channels.
The slice accepts a CompAck at any time after it has sent, or a forwarding owner
has been asked to send, the response that the CompAck closes.

7.5 Data
--------

DAT carries the three opcodes below. Each message is two flits, beat 0 and
beat 1.

======= ============ ===================================================================
Opcode  Name         Use
======= ============ ===================================================================
0x0     CompData     line to a requester, from the slice or a forwarding owner. Node is
                     the requester, tag the requester tag, state the state granted.
0x1     WriteData    line or operand from a core after CompDBID. Tag is the dbid.
0x2     SnpData      dirty line from a snooped core to the slice. Tag is the home tag.
======= ============ ===================================================================

Opcodes 0x3 to 0x7 are reserved. CompData is never sent to the slice.

7.6 Far atomics
---------------

A far atomic operates on the 8-byte little-endian word at ``addr``, which must be
8-byte aligned. The slice invalidates all cached copies, the requester's
included, before it executes the operation, and the line is left I in all
caches. The operand travels in beat 0 of the WriteData that follows CompDBID, and
beat 1 is ignored. The operations are listed below.

=========== ========================================== ==================================
Opcode      New value                                  Operand in beat 0
=========== ========================================== ==================================
AtomicSwap  operand                                    bytes 0 to 7
AtomicCas   swap value if old equals compare value,    compare value in bytes 0 to 7,
            otherwise old                              swap value in bytes 8 to 15
AtomicAdd   old + operand, modulo 2^64                 bytes 0 to 7
AtomicAnd   old AND operand                            bytes 0 to 7
AtomicOr    old OR operand                             bytes 0 to 7
AtomicXor   old XOR operand                            bytes 0 to 7
=========== ========================================== ==================================

The old value is returned in bytes 0 to 7 of beat 0 of a CompData with state I,
and the other bytes of that CompData are zero. The new line is written to
memory before any later request of the line reads it.

Atomics to different lines proceed in parallel, and atomics to one line are
served one after another in the order they were taken. An atomic is a write for
conflicts (section 9.2), so it wins against live transactions of other cores.

A far atomic whose lookup finds its core's transaction ACTIVE aborts that
transaction with cause ATOMIC and is answered Comp FAIL without effect. Section
10 gives the outcome when the atomic meets another abort of its core. An atomic
whose memory read fails is answered CompData status ERR with all data zero,
writes nothing, and leaves the line I in all caches.

7.7 Message sequences
---------------------

The usual message sequences are listed below. The CompData of a forwarding
owner, and the CompAck that follows it, may overlap with the owner's SnpResp,
and messages on different channels may arrive in any order (section 5.2).

============================ ======================================================================
Flow                         Messages in order
============================ ======================================================================
Read miss                    ReadShared or ReadUnique (REQ). CompData beats 0 and 1 (DAT). CompAck
                             (RSP).
Read of an owned line        ReadShared (REQ). SnpFwdShared to the owner (SNP). The owner sends
                             CompData to the requester (DAT), SnpData to the slice if dirty (DAT)
                             and SnpResp fwd=1 (RSP). CompAck (RSP).
ReadUnique of a shared line  ReadUnique (REQ). SnpInv to the sharers (SNP). One SnpResp per sharer
                             (RSP). CompData from the slice (DAT). CompAck (RSP).
Upgrade                      Upgrade (REQ). SnpInv to the other sharers, if any (SNP). One SnpResp
                             per sharer (RSP). Comp OK state E (RSP). CompAck (RSP).
WriteBack                    WriteBack (REQ). CompDBID (RSP). WriteData beats 0 and 1 with tag dbid
                             (DAT).
Evict                        Evict (REQ). Comp OK (RSP).
Retry                        Request (REQ). RetryAck (RSP). Later CreditGrant (RSP). The request
                             again with granted=1 (REQ), or CreditReturn (REQ).
Far atomic                   Atomic request (REQ). SnpInv to the holders, if any (SNP), and their
                             SnpResp (RSP). CompDBID (RSP). WriteData with the operand (DAT).
                             CompData with the old value (DAT).
Transaction                  TxBegin (REQ) to each slice, Comp OK (RSP). Transactional requests as
                             their plain forms. Commit (REQ) to each slice, Comp OK or FAIL (RSP).
Abort by a slice             Abort (SNP). AbortAck (RSP). Abort (REQ) from the core to the other
                             slices, each answered Comp OK (RSP).
============================ ======================================================================

8 Coherence
===========

8.1 Cache states
----------------

A core holds each line in one of the states below.

====== ====================================================================
State  Meaning
====== ====================================================================
M      only copy, dirty. Memory may be stale.
E      only copy, clean
S      one of possibly several clean copies
I      no copy
====== ====================================================================

E is granted with the right to write, so a core turns E into M without telling
the slice.

8.2 Directory states
--------------------

The directory entry of a line is in one of the states below. The holder set
always contains all cores that can hold the line, and it can contain cores that
no longer do.

====== ===== ======================================================================
State  Code  Meaning
====== ===== ======================================================================
I      0     no core holds the line. The way is free.
S      1     the holder set may hold clean copies
E      2     one owner may hold the line in E or M
POISON 3     the entry was lost to an uncorrectable error (section 14.6). The way
             names no line and is not free.
====== ===== ======================================================================

A poisoned way never matches a request and is never chosen as a victim. Only a
flush of that way changes it, and the flush writes I (section 15.3).

The large build (format 0) names up to three holders by pointer. A fourth
distinct sharer switches the entry to a coarse vector of 16 groups, where group
g covers cores 4g to 4g+3, and a set group bit names all cores of the group.
The small build (format 1) names each holder in a 16-bit vector. The proof
build follows the format it is built with, and in format 0 its fourth sharer
also switches the entry to the coarse vector, with one core per group.

Each entry also records speculation in the fields below.

- Format 0 has a speculative-reader bit and a 2-bit epoch per pointer, and
  format 1 has two speculative pointers, each holding a core, a valid bit and
  an epoch.
- A speculative-writer flag applies to the owner.
- An overflow bit makes all holders count as speculative readers.

8.3 Directory transitions
-------------------------

Each request is decided in one directory lookup, in the steps below.

1. Stale speculative state is resolved (section 9.3).
2. The conflict rules of section 9.2 pick a winner and abort the losers. A
   transactional requester that loses is answered Comp FAIL and the entry does
   not change. A losing speculative writer is removed from the holder set
   without a snoop.
3. The remaining entry is decided by the table below, where R is the requester,
   O an owner other than R, and "others" the holders other than R.

======================== ================ ================== ============ ============================
Request                  Entry            Snoop              New entry    Answer to R
======================== ================ ================== ============ ============================
ReadShared, TxReadShared I, or R alone    none               E, owner R   CompData E from memory
ReadShared, TxReadShared S with others    none               S, others    CompData S from memory
                                                             and R
ReadShared, TxReadShared E, owner O       SnpFwdShared to O  S, O and R   CompData S from O, or from
                                                                          memory if O answers fwd=0
ReadUnique, TxReadUnique I, or R alone    none               E, owner R   CompData E from memory
ReadUnique, TxReadUnique S with others    SnpInv to others   E, owner R   CompData E from memory
ReadUnique, TxReadUnique E, owner O       SnpFwdUnique to O  E, owner R   CompData E from O, or from
                                                                          memory if O answers fwd=0
Upgrade, TxRegWrite      names R, not     SnpInv to others,  E, owner R   Comp OK state E
                         coarse           if any
Upgrade, TxRegWrite      does not name R, none               unchanged    Comp FAIL
                         or coarse
TxRegRead                names R          none               unchanged    Comp OK
TxRegRead                does not name R  none               unchanged    Comp FAIL
WriteBack                E, owner R       none               I            CompDBID, data to memory
WriteBack                any other        none               R removed if Comp OK
                                                             named
WriteClean               E, owner R       none               unchanged    CompDBID, data to memory
WriteClean               any other        none               unchanged    Comp OK
Evict                    any              none               R removed    Comp OK
Atomic                   any              SnpInv to every    I            CompDBID, then CompData with
                                          holder, R included              the old value
======================== ================ ================== ============ ============================

The following rules complete the table:

- A read that misses takes a free way, or evicts a victim (section 8.5). No other
  request allocates a way, and an Upgrade, TxRegRead, TxRegWrite, WriteBack,
  WriteClean or Evict that misses changes nothing.
- A request that misses in a set holding a poisoned way is answered as section
  14.6 gives, and not by this table. The rules of sections 7.6 and 9.1 for
  transactional requests and atomics come first.
- Whether R holds the line is known from its opcode only. A data read from a core
  that the entry already names is served as if that core held nothing, and the
  entry is rewritten. This covers an owner that lost its line after a Commit
  that another slice aborted.
- Removing R from a coarse entry leaves the group bit set. Removing the last
  holder leaves the entry I.
- A coarse entry names R through its group bit even after R has lost its copy.
  An Upgrade or TxRegWrite that finds a coarse entry therefore fails, and the core
  reads the line with ReadUnique or TxReadUnique. A TxRegRead can still be granted
  to a core that no longer holds the line, and that core treats the grant as
  failed (section 8.4).
- A coarse entry never counts as "R alone".
- The transactional forms set R's speculative-reader bit (TxReadShared,
  TxRegRead) or make R the speculative writer (TxReadUnique, TxRegWrite), both
  with R's current epoch. A request never clears R's own live speculative bits.
- Dirty data from a forwarding owner goes to memory as well, so the line is
  clean in memory whenever the state is S.
- The slice sends CompData, or Comp for an Upgrade or TxRegWrite, only after all
  SnpResp of the request have arrived, and after the dirty data, if any, is held
  for memory.
- When the memory read of a read request fails, the entry changes as for
  status OK and the requester receives CompData status ERR (section 14.3).

8.4 Requester rules
-------------------

A core must follow the rules below. The reference model treats any departure as
an error of the core.

- A core keeps at most one request outstanding per line. An Evict counts as
  outstanding until its Comp arrives.
- Clean lines leave a cache only by Evict. Dirty lines leave by WriteBack.
- A core sends CompAck after CompData (status OK or ERR) of any read, and after
  Comp OK of an Upgrade, TxRegRead or TxRegWrite. It sends no CompAck after
  Comp FAIL, ERR or NOTSUP, after CompDBID, or after an atomic.
- A core answers each snoop, also for a line with a request outstanding. While a
  WriteBack or WriteClean is outstanding it answers from the copy it still holds.
- A core that has sent WriteBack serves no load or store from the line. It keeps
  the data only to answer snoops and to send WriteData, because the slice may
  already have removed it from the entry.
- A core whose copy was invalidated while its Upgrade, TxRegRead or TxRegWrite
  was outstanding, and that then receives Comp OK, sends CompAck, treats the
  request as failed and requests the line again with a data read.
- A core keeps any copy it still holds when its TxRegRead or TxRegWrite is
  answered Comp FAIL. The slice answers a registration of a transaction that it
  has already aborted with Comp FAIL and leaves the entry naming the core, for
  example after a far atomic inside the transaction, so an M copy may hold the
  only current data.
- A transaction registers the first speculative read of each line, with
  TxReadShared or, when the line is held, TxRegRead. It registers the first
  speculative write with TxReadUnique or, when the line is held, TxRegWrite. This
  holds also for a line held E or M.
- A speculatively written line is never sent as dirty data. A core that holds M
  writes the line back with WriteClean before its first speculative write, so
  memory always holds the committed data.
- After sending Commit, a core holds its snoop responses for speculatively
  written lines until all slices have answered the Commit. If the transaction
  committed it then answers from the line, and otherwise it answers I.
- A core sends TxBegin only when none of its far atomics is outstanding, and
  sends a far atomic inside a transaction only after all slices have answered
  its TxBegin. Such an atomic takes effect when its lookup comes after the
  slice decided to abort the transaction, for any cause, even when the Abort is
  not yet on SNP (section 10). The core learns whether it took effect from the
  answer, CompData or Comp FAIL, and accepts the answer and the Abort in either
  order.

The required behaviour of a core for one line is given below. "Pending"
means that a request for the line is outstanding.

================ ==================================== ==============================================
Core state       Event                                Action and next state
================ ==================================== ==============================================
I                load or store                        ReadShared or ReadUnique, pending
I                speculative load or store            TxReadShared or TxReadUnique, pending
S, E or M        first speculative load               TxRegRead, pending
S or E           first speculative store              TxRegWrite, pending
M                first speculative store              WriteClean, then TxRegWrite
pending read     CompData state X                     install in X, CompAck
pending read     CompData status ERR                  install in X, CompAck, report the error
pending TxRead   Comp FAIL                            stay I, the transaction has aborted
S                store                                Upgrade, pending
pending Upgrade  Comp OK, copy still held             E, CompAck
pending Upgrade  Comp OK, copy invalidated meanwhile  CompAck, then ReadUnique
pending Upgrade  Comp FAIL                            ReadUnique, pending
pending Reg      Comp OK, copy still held             keep the state (E after TxRegWrite), CompAck
pending Reg      Comp OK, copy invalidated meanwhile  CompAck, then TxReadShared or TxReadUnique
pending Reg      Comp FAIL                            keep the state, then TxReadShared or
                                                      TxReadUnique if the transaction is still
                                                      live
S or E           replacement                          Evict and drop at once (I), pending until Comp
M                replacement                          WriteBack, pending, keep the data
pending WB       CompDBID                             WriteData from the copy held, I
pending WB       Comp OK                              I, send nothing
M                clean                                WriteClean, pending, keep the data
pending WC       CompDBID                             WriteData, E
pending WC       Comp OK                              keep the state reached after any snoop
any              far atomic                           Atomic request, pending
pending atomic   CompDBID                             WriteData with the operand
pending atomic   CompData                             old value in bytes 0 to 7, no CompAck
pending atomic   Comp FAIL                            no effect, the transaction has aborted
pending atomic   CompData inside a transaction        old value, the atomic took effect and the
                                                      transaction has ended
any              RetryAck                             wait for CreditGrant (section 11)
any              Abort of the current epoch           as section 9.6 gives
S or E           SnpInv                               I, SnpResp I
M                SnpInv                               I, SnpData, SnpResp I dirty=1
E                SnpFwdShared                         CompData S to rq_node, S, SnpResp S fwd=1
M                SnpFwdShared                         CompData S, SnpData, S, SnpResp S fwd=1
                                                      dirty=1
E                SnpFwdUnique                         CompData E to rq_node, I, SnpResp I fwd=1
M                SnpFwdUnique                         CompData E, SnpData, I, SnpResp I fwd=1
                                                      dirty=1
I                any snoop                            SnpResp I fwd=0 dirty=0
================ ==================================== ==============================================

In the table, TxRead stands for TxReadShared and TxReadUnique, and Reg for
TxRegRead and TxRegWrite. A core that holds S when a forward snoop arrives
forwards the line as it would from E.

8.5 Victims and back-invalidation
---------------------------------

A read that misses in a full set evicts one way. The victim is chosen among the
ways that no request in progress holds. A way is held from the lookup of a request
that allocated or hit it until the request ends, and until its CompAck has
arrived when one is expected. Invalid ways and ways whose only holder is a
speculative writer of an aborted epoch are taken first, and ways with live
speculative bits last. A way that carries live speculative bits of the
requester's own transaction is not its victim, and section 9.6 gives the
outcome when only such ways are left. If all ways are held, or the eviction
buffer is full, the request waits and looks up again, and no transaction is
aborted.

The victim's holders are back-invalidated with SnpInv under a home tag of 128 or
more, and a dirty holder sends SnpData, which the slice writes to memory. A
speculative writer whose epoch was aborted holds nothing and is not snooped
(section 9.3). A victim whose only holder is such a writer is taken without an
eviction and is not counted in CNT_EVICTIONS. Each live speculative holder of
the victim, and under overflow each holder with an ACTIVE transaction, is
aborted with cause CAPACITY. A request for the victim line waits until all
responses have arrived and then misses.

9 Transactions
==============

9.1 Transaction table
---------------------

The slice keeps one record per core with a state, a 32-bit start timestamp and a
2-bit epoch. A core sends TxBegin, Commit and Abort to all slices, and each
slice ends a transaction exactly once, by a Commit, by its own abort or by
the core's Abort. Epochs therefore advance in step at all slices. The states
of a record are listed below.

=========== =========================================================================
State       Meaning
=========== =========================================================================
IDLE        no transaction
ACTIVE      transaction running, its speculative bits are live
COMMITTING  Commit received, waiting until no earlier lookup can abort it
ABORTING    aborted by the slice, Abort sent, waiting for AbortAck
HELD        TxBegin received but not yet answered, waiting for AbortAck of the
            previous transaction, for the new epoch to be scrubbed, or both
=========== =========================================================================

The transitions of a record are given below. "Advance" moves the epoch to the
next value and records whether the old epoch committed or aborted.

=========== ================================== ============================================ ===========
State       Event                              Action                                       Next
=========== ================================== ============================================ ===========
IDLE        TxBegin, epoch clean               record timestamp, Comp OK                    ACTIVE
IDLE        TxBegin, epoch not clean           record timestamp                             HELD
IDLE        Commit                             Comp FAIL                                    IDLE
IDLE        core Abort                         Comp OK                                      IDLE
ACTIVE      Commit                             mark committing                              COMMITTING
ACTIVE      slice decides to abort             advance (aborted), send Abort                ABORTING
ACTIVE      core Abort                         advance (aborted), Comp OK                   IDLE
ACTIVE      TxBegin                            Comp ERR, log TX_STATE                       ACTIVE
COMMITTING  every earlier lookup done,         advance (committed), Comp OK                 IDLE
            none aborted the core
COMMITTING  an earlier lookup aborts the core  advance (aborted), send Abort, Comp FAIL     ABORTING
COMMITTING  TxBegin, Commit or core Abort      Comp ERR, log TX_STATE                       COMMITTING
ABORTING    AbortAck                           none                                         IDLE
ABORTING    TxBegin                            record timestamp, AbortAck still owed        HELD
ABORTING    Commit                             Comp FAIL                                    ABORTING
ABORTING    core Abort                         Comp OK                                      ABORTING
HELD        AbortAck, while owed               AbortAck no longer owed                      HELD
HELD        no AbortAck owed, epoch clean      Comp OK to the TxBegin                       ACTIVE
HELD        TxBegin, Commit or core Abort      Comp ERR, log TX_STATE                       HELD
any         AbortAck not owed                  drop, log UNEXP_RSP                          unchanged
=========== ================================== ============================================ ===========

A slice abort decision for a core that is not ACTIVE or COMMITTING, or for an
epoch that is no longer current, has no effect. A transactional request
(TxReadShared, TxReadUnique, TxRegRead, TxRegWrite) from a core that is not
ACTIVE is answered Comp FAIL. This covers requests still in flight when their
transaction was aborted.

A core must wait for the TxBegin answers of all slices before it sends a
transactional request, Commit or Abort. It sends Commit only when all its
transactional requests have completed, and after Commit it sends no Abort. It
sends TxBegin only when no request of its previous transaction is outstanding,
and after a self-abort only when every slice has answered its Abort.

9.2 Conflicts
-------------

Each access is classed as a read or a write. A read conflicts with the live
speculative writer of another core. A write conflicts with every live
speculative reader and the live speculative writer of other cores, including
the holders that overflow counts as readers (section 9.4). The classes are
listed below.

=========== =====================================================================
Class       Requests
=========== =====================================================================
Read        ReadShared, TxReadShared, TxRegRead, DMA read
Write       ReadUnique, Upgrade, TxReadUnique, TxRegWrite, far atomics, DMA write
None        WriteBack, WriteClean, Evict
=========== =====================================================================

A DMA read of a line held E invalidates the owner (section 13), so it also
conflicts with a live speculative reader that is the owner.

The winner of a conflict is chosen by POLICY.older_wins as follows:

- Non-transactional requests and DMA accesses always win.
- Under requester-wins (older_wins = 0) a transactional requester always wins.
- Under older-wins (older_wins = 1) a transactional requester wins only if it is
  older than all conflicting transactions.

Transaction a is older than b when (ts_b - ts_a), taken as a signed 32-bit
number, is positive. Equal timestamps are ordered by core number, the lower
first. Cores must start live transactions less than 2^31 timestamp ticks
apart.

All losers are aborted. A requester that loses is aborted with cause CONFLICT
and its request is answered Comp FAIL. Holders that lose are aborted with cause
CONFLICT, or DMA when the requester is the DMA port. A core's own speculative bits
never conflict with its own requests. The policy is read at each lookup, so a
change applies from the next lookup that reaches its decision, and decisions
already made stand.

9.3 Epochs and stale bits
-------------------------

A speculative bit is live when its core is ACTIVE and the bit's epoch equals the
core's current epoch. A Commit or abort advances the epoch, so the bits of the
ended transaction become stale at once, without any walk of the directory. A
stale bit is resolved from the outcome of its epoch:

- A stale reader bit is cleared.
- A stale writer of a committed epoch stays as an ordinary owner.
- A stale writer of an aborted epoch is treated as holding nothing, and is never
  snooped, because the core discards the line when it aborts.

Bits of a core in COMMITTING count as committed for each lookup that starts
after the Commit was received. An entry that a lookup writes is written with
its stale bits resolved.

9.4 Overflow and false conflicts
--------------------------------

An entry sets its overflow bit when it enters coarse mode while a pointer carries
a speculative bit, when a speculative reader arrives in coarse mode, or when a
format 1 entry has no free speculative pointer. The bit clears only when the
holder set is emptied or replaced by a single owner. Under overflow each holder
with an ACTIVE transaction counts as a speculative reader. When overflow clears
because the requester becomes the single owner, the requester keeps a
speculative-reader bit if it was a holder and its transaction is ACTIVE, because
overflow counted it as a reader. An abort that only overflow or coarse-group
membership caused is counted in CNT_FALSE_CONFLICT.

A core whose cache must drop a line of its live read or write set aborts its
own transaction with cause EVICT before it sends the Evict, and drops a
speculatively written line without WriteBack. An Evict that still finds a live
speculative bit of its core on the line, or finds overflow set while its core
has an ACTIVE transaction, aborts that core with cause CAPACITY, because the
entry would otherwise lose its only record of the speculative read. A
WriteBack raises no abort, because the core has already ended its transaction
under the rule above.

9.5 Scrubber and TxBegin hold
-----------------------------

A 2-bit epoch value comes round again after four transactions, so stale bits of
an epoch must be gone before it is reused. A set map holds one bit per set,
which is set when a speculative bit is written into the set. The scrubber
visits marked sets in lookup slots left free, resolves their stale bits, and
clears the mark of a set that has no speculative bit left. It takes at least one
slot in every P cycles. P is SCRUB.period, 64 when the field is zero and 16 when
the field is 1 to 15. While any TxBegin is HELD, P is 16.

A pass is one sweep over the map. A visit that finds a directory error is made
again (section 14.6), and a pass ends only when every visit of its sweep has
been made without one. An epoch that ends in pass p is clean at the end of pass
p+1. A TxBegin whose new epoch is not clean is held, so a core can run up to
three transactions within one pass without a hold.

9.6 Aborts and causes
---------------------

The slice aborts a core by sending Abort on SNP with the cause and the epoch it
kills, and the core answers AbortAck. Aborts have strict priority over snoops on
SNP. A core that receives an Abort for its current transaction must follow
the rules below.

- It discards all speculatively written lines and all lines registered for a
  speculative write, written or not. A line whose grant arrives after the Abort
  is discarded after its CompAck.
- It keeps its clean lines that were only speculatively read.
- It answers AbortAck, and sends Abort with the same cause to the other slices
  unless it has already sent Commit.
- It answers later transactional grants and failures as section 8.4 gives.

An Abort whose epoch is not the core's current one is answered AbortAck and has
no other effect. The cause codes are listed below.

====== ========== ====================================================================
Code   Name       Raised by
====== ========== ====================================================================
0x0    NONE       never sent
0x1    CONFLICT   the slice, for a loser of a conflict
0x2    CAPACITY   the slice, for a directory eviction or flush of a line with live
                  speculative bits, an Evict that drops a speculative record, or a
                  read miss that could evict only lines of its own transaction
0x3    ATOMIC     the slice, for a far atomic inside a transaction (section 7.6)
0x4    DMA        the slice, for a holder that conflicts with a DMA access
0x5    SELF       the core, for an explicit abort
0x6    EVICT      the core, when its cache drops a line of its read or write set
0x7-F  reserved
====== ========== ====================================================================

An Abort with cause ATOMIC is sent only together with Comp FAIL to a far atomic
of the same core (section 10).

A read miss finds no victim when some way of its set is not held and every way
that is not held carries live speculative bits of the requester's own
transaction. Overflow counts as such a bit while the requester is a holder of
the entry with an ACTIVE transaction (section 9.4). The lookup evicts no way,
and the slice aborts the requester's transaction with cause CAPACITY. A
transactional request (TxReadShared or TxReadUnique) is then answered Comp
FAIL. A non-transactional request (ReadShared or ReadUnique) is not answered at
that lookup. It waits and looks up again, and once the bits of the aborted
epoch are stale it receives the usual answer of its request.

9.7 Abort latency
-----------------

An Abort is on SNP within 12 cycles of the lookup that decided it, counted from
the cycle in which the lookup reads the directory, when SNP holds a credit and
no other Abort is waiting.

10 Requests that meet
=====================

The slice keeps at most one request in progress per line. A request that finds
its line busy in a tracker, the ack table or the eviction buffer waits behind
it, and waiting requests proceed in the order in which they were taken from REQ.
The outcome for each case in which requests meet on one line or resource is
given below.

======================================= ==============================================================
Case                                    Outcome
======================================= ==============================================================
Two cores on one line                   Served in the order taken from REQ. The second sees the entry
                                        left by the first, including its CompAck.
A request and an Evict by another core  Evict is not ordered with requests. Both orders are correct,
                                        because the evicting core has dropped the line and answers a
                                        snoop with I, fwd 0.
A request and a WriteBack or WriteClean The WriteBack waits behind the request. If the owner was
                                        snooped meanwhile, it answered from its copy, and its
                                        WriteBack then gets Comp OK and sends no data.
A snoop and a pending request           The snooped core answers the snoop. Its pending Upgrade or
                                        registration then fails at its lookup, or, if granted, is
                                        treated as failed (section 8.4).
Commit and an abort of one core         An abort decided by a lookup that read the directory before
                                        the Commit arrived wins, and the Commit is answered FAIL.
                                        Later lookups treat the core as committed.
Commit and AbortAck                     A Commit that arrives after the AbortAck of its own aborted
                                        transaction finds the record IDLE and is answered FAIL.
TxBegin and AbortAck                    TxBegin is held until the AbortAck of the previous transaction
                                        has arrived, in either order (section 9.1).
Conflict abort and far atomic of one    The first of the two lookups decides, as given below.
core
Core Abort and far atomic of one core   The atomic is performed if the core Abort reaches the slice
                                        before the atomic's lookup, and is answered Comp FAIL
                                        otherwise. An Abort with cause ATOMIC follows only if the
                                        atomic's lookup ended the transaction before the core Abort
                                        arrived.
Core Abort and slice Abort              Whichever comes first ends the transaction. The other has no
                                        further effect, and the epoch advances once. When both reach
                                        the slice in one cycle, the core Abort comes first and no
                                        Abort is sent.
DMA and a core on one line              Served in the order taken, the DMA access counting as taken
                                        when it takes a place.
Two DMA transactions, one ID            Responses return in the order that section 13.2 gives.
A flush and a request                   A flush waits until no request holds the way. A request that
                                        arrives during the flush waits behind the eviction and then
                                        misses.
Policy change, live transactions        Each lookup uses the policy in force at its decision
                                        (section 9.2). The older-wins guarantee holds for every
                                        decision made under older-wins.
Split Commit outcome                    A slice that answered committed keeps the core as an ordinary
                                        owner of the lines it wrote. The core discards them, so a
                                        later forward is answered fwd 0 and memory, which holds the
                                        committed data, supplies the line.
Memory read after a write               The read returns the newest data (section 12).
Requests to different lines             Not ordered, and may complete in any order.
======================================= ==============================================================

A core's conflict abort and its own far atomic meet as follows. Core C has an
ACTIVE transaction with a live speculative bit on line A, and sends a far atomic
to line B. A request of another core or of the DMA port to line A makes C lose
a conflict. Lookups are made one at a time, and an abort counts as done at the
lookup that decides it, before its Abort is on SNP. The two orders of the
lookups have the outcomes below.

- The lookup of line A comes first. It aborts C with cause CONFLICT, or DMA for
  the DMA port. The atomic's lookup finds the transaction ended, so the atomic is
  performed as if C had no transaction. C receives CompDBID, sends WriteData
  and receives CompData with the old value, and line B is left I in all caches.
- The atomic's lookup comes first. It aborts C with cause ATOMIC, and the
  atomic is answered Comp FAIL without effect. The later lookup of line A aborts
  nothing, because the transaction has ended, so C receives one Abort.

The same holds when the lookup of line A aborts C with cause CAPACITY, and for
two far atomics of C to different lines. In that case the first lookup aborts
C with cause ATOMIC and its atomic is answered Comp FAIL, and the later atomic is
performed.

In no order is Comp FAIL to the atomic paired with an Abort of another cause,
and an atomic is never performed while its transaction stays ACTIVE. The Abort
on SNP and the atomic's answer on RSP or DAT are not ordered (section 5.2).

11 Retry and credit grants
==========================

Requests other than Evict, TxBegin, Commit, Abort and CreditReturn need a
place. A place is one of the TRACKERS request trackers or one of the
RQ_ENTRIES entries of the request queue (section 2), which holds requests in
the order they were taken until a tracker frees. A request without the granted
flag is taken if a place is free and not reserved, and no grant is owed.
Otherwise the slice answers RetryAck and owes the core one grant.

Each core that is owed grants holds one entry in a first-in first-out grant
queue, together with a count of grants owed. Each time a place frees while the
grant queue is not empty, the place is reserved for the core at the head, a
CreditGrant is sent to it, and the core moves to the tail if it is still owed
a grant. The DMA port holds an entry in the same grant queue when it waits, so
no requester waits forever. For one core, a CreditGrant is never sent before
the RetryAck that it answers.

A core that receives a CreditGrant resends a retried request with granted = 1,
which uses the reservation. A core that no longer needs the grant, for example
because its transaction aborted, returns it with CreditReturn. The granted flag
is ignored on requests that need no place.

New requests never hold off a grant. While a grant is owed and a place is free
and not reserved, the slice takes no request from REQ until the place is
reserved. The reservation waits only for the RetryAck and error answers already
queued in the slice, at most four. A run of new requests that are each answered
RetryAck therefore cannot keep a free place from its CreditGrant. Once every
place is reserved, the slice waits for the granted requests and CreditReturns.
A core that sends new requests while it holds a grant delays its own granted
request behind them on REQ (section 5.2), and its reserved place stays unused
meanwhile.

12 Memory port
==============

The slice reads and writes whole lines through its AXI4 master. Each transfer
is one line of two 256-bit beats. The fields driven are listed below.

=========================== ==========================================================
Field                       Value
=========================== ==========================================================
``araddr``, ``awaddr``      line address, bits [5:0] zero
``arid``                    tracker number
``awid``                    write-back buffer line number
``arlen``, ``awlen``        1 (two beats)
``arsize``, ``awsize``      5 (32 bytes)
``arburst``, ``awburst``    INCR
``arcache``, ``awcache``    0010
``arlock``, ``awlock``      0
``arprot``, ``awprot``      000
``arqos``, ``awqos``        0
``wstrb``                   all ones
=========================== ==========================================================

The slice has at most one read outstanding per ARID. Any number of writes with
one AWID can be outstanding, at most WOT_ENTRIES writes in all. The slice
accepts read data of different IDs interleaved.

A read of a line waits while an earlier write of that line is held for memory or
awaits its B response. A write of a line waits while an earlier write of that
line awaits its B response, so writes reach memory in order.

13 DMA port
===========

13.1 Transactions
-----------------

The AXI4 slave serves I/O-coherent DMA. A transaction must stay within one
64-byte line of this slice, use burst INCR, or FIXED with a length of one beat,
and have a size of at most 32 bytes. It stays within its line when
Aligned(AxADDR, size) modulo 64, plus (len+1) times 2^size, is at most 64.
Narrow and unaligned transfers are served. Beat k of a transaction addresses
the 32-byte half of the line that holds its AXI beat address, and read data is
returned as that whole half.

Each transaction accepted on AW or AR, error and exclusive ones included, holds
one of DMA_ENTRIES entries from its address handshake to its last R beat or its
B handshake, so up to DMA_ENTRIES transactions, reads and writes together, are
in progress at once.

A DMA read returns the current data of the line without caching it. If the
line is held E, the owner is invalidated with SnpInv and the entry is left I, and
a dirty owner's data is written to memory and returned. A line held S or I is
read from memory, and its entry does not change.

A DMA write writes the bytes selected by WSTRB. The port takes all W beats of a
write before the write takes a place, and takes W beats only for a write
whose address it has already taken. All holders are then invalidated, a
partial write is merged with the current data (a dirty owner's line or
memory), and the line is written to memory and left I in all caches. A write
whose 64 strobes are all set over its beats does not read memory.

Live speculative holders that conflict with a DMA access are aborted with cause
DMA (section 9.2). The DMA port takes a place like a core, and waits for one
with an entry in the grant queue (section 11). At most one of its transactions
waits for a place at a time, and transactions take places in the order they
become ready, a read at its address handshake and a write at its last W beat.

13.2 Responses
--------------

A write is answered once its line has been handed to the write-back buffer, so
every later read of the line sees it. A read returns its len+1 beats after the
line has been read, with RLAST on the last. RRESP and BRESP are OKAY, or SLVERR
when the memory read of the line failed, in which case a write writes nothing.

Responses with the same ID return in the order the transactions were accepted,
reads among reads and writes among writes. A read and a write are not ordered,
even with one ID. The R beats of one transaction are never interleaved with
those of another. R beats answered SLVERR carry zero data.

Exclusive accesses (AxLOCK = 1) are not supported. An exclusive read is served
as a normal read and answered OKAY, which tells the master that exclusive
access failed. An exclusive write takes its beats, writes nothing, takes no
place and is answered OKAY in its position in the order of its ID.
AxCACHE, AxPROT and AxQOS are ignored. Error responses are given in section
14.4.

14 Errors
=========

14.1 Malformed requests
-----------------------

The slice checks each request in the order below, and the first failing check
decides the answer and the error code. An error answer is Comp with status ERR
to the source, with the request tag and address, and the request has no other
effect.

==== ================================================== ================= ===============
No.  Check                                              Answer            Logged
==== ================================================== ================= ===============
1    src is NUM_CORES or more                           none, dropped     BAD_SOURCE
2    opcode reserved (0x14 to 0x1F)                     Comp ERR          BAD_OPCODE
3    request type not built (section 17)                Comp NOTSUP       NOT_SUPPORT
4    addr[8:6] is not slice_id, on a request that       Comp ERR          WRONG_SLICE
     names a line
5    atomic address not 8-byte aligned                  Comp ERR          MISALIGNED
6    TxBegin, Commit or Abort in a state where the      Comp ERR          TX_STATE
     table of section 9.1 gives Comp ERR
7    granted = 1 while the core holds no reservation    Comp ERR          BAD_CREDIT
==== ================================================== ================= ===============

A CreditReturn while the core holds no reservation is dropped without an
answer and logged BAD_CREDIT with address zero. A request that merely finds a
state other than it expects (an Upgrade that is not named, a WriteBack from a
core that is no longer owner) is not an error, and is answered as section 8.3
gives.

14.2 Unexpected flits
---------------------

Inbound RSP and DAT flits that no part of the slice expects are dropped and
logged. The cases are listed below.

======================================================================== ===============
Flit                                                                     Logged
======================================================================== ===============
SnpResp whose home tag is not waiting for responses                      UNEXP_RSP
SnpResp from a core that the snoop of its home tag did not target        UNEXP_RSP
SnpResp from a core that has already answered the snoop of its home tag  UNEXP_RSP
CompAck that matches no request awaiting CompAck for that core and line  UNEXP_RSP
AbortAck from a core that owes none                                      UNEXP_RSP
RSP with an outbound or reserved opcode                                  UNEXP_RSP
WriteData or SnpData whose tag is not waiting for data                   UNEXP_DAT
CompData, or a DAT flit with a reserved opcode                           UNEXP_DAT
======================================================================== ===============

An inbound RSP flit whose node is NUM_CORES or more is dropped and logged
BAD_SOURCE on channel RSP, whatever its opcode. The node of an inbound DAT flit
is not checked, because DAT is matched by tag alone.

Each snoop keeps its target vector until its last response. A SnpResp counts
only when its node is a target of the snoop that its home tag names and has not
answered that snoop before. Any other SnpResp is dropped with its fwd and dirty
bits, so it neither completes the snoop nor changes what the snoop reports.

14.3 Memory errors
------------------

A read with RRESP other than OKAY is logged AXI_READ. Its data reaches the
requester as CompData with status ERR in both beats, or reaches the DMA master
with RRESP SLVERR. A write with BRESP other than OKAY is logged AXI_WRITE, and
nothing else is done.

14.4 DMA errors
---------------

The DMA port answers DECERR for a transaction whose first line belongs to
another slice, and SLVERR for one that crosses a line or uses an unsupported
burst or size. DECERR is checked first. An error transaction takes no place and
touches no line. An error write takes all its W beats before BRESP, and an error
read returns len+1 beats of zero data with the error response and RLAST on the
last. Both keep their position in the order of their ID. Each error transaction is
logged with code DMA on channel AXI, with AxADDR as the address. A transaction
answered SLVERR because its memory read failed is logged only once, as
AXI_READ by the memory read (section 14.3).

14.5 Error log
--------------

Errors are recorded in ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI. The log keeps the
first error until software clears it through ERR_CLEAR, and a later error only
sets the overflow bit. When several errors occur in one cycle, one of them is
logged and the others set the overflow bit. An error that a unit cannot report
at once, because an earlier error of the same unit still waits, is reported
later. If the unit must drop it, the overflow bit is set at once when the log
holds an error, and otherwise on the entry logged next. The fields logged for
each channel are given below.

======= ====================================== ===================================
Channel Node                                   Address
======= ====================================== ===================================
0 REQ   src of the request                     addr of the request, zero for
                                               a CreditReturn
1 RSP   node of the flit                       addr of the flit
2 DAT   node of the flit                       zero
3 AXI   zero                                   line address, or AxADDR for DMA
4 DIR   zero                                   set in [15:0], way in [19:16]
======= ====================================== ===================================

The error codes are listed below.

====== ============ ==============================================================
Code   Name         Meaning
====== ============ ==============================================================
0x1    BAD_OPCODE   reserved REQ opcode
0x2    WRONG_SLICE  request for a line of another slice
0x3    MISALIGNED   atomic not 8-byte aligned
0x4    BAD_SOURCE   src of a request, or node of an inbound RSP, out of range
0x5    NOT_SUPPORT  request type not built
0x6    TX_STATE     TxBegin, Commit or Abort in a state that does not allow it
0x7    UNEXP_RSP    unexpected RSP flit
0x8    UNEXP_DAT    unexpected DAT flit
0x9    AXI_READ     memory read error
0xA    AXI_WRITE    memory write error
0xB    DMA          DMA transaction answered SLVERR or DECERR
0xC    BAD_CREDIT   granted flag or CreditReturn without a reservation
0xD    DIR_UNCORR   uncorrectable directory error (section 14.6)
0xE    DIR_HARD     hard directory error (section 14.6)
====== ============ ==============================================================

14.6 Directory errors
---------------------

Each way of a directory row is a 64-bit slot, which holds the entry and its zero
pad bits, and each slot has 8 check bits of a Hsiao code that corrects a
single-bit error and detects a double-bit error. Every lookup checks every way
of the row it reads, whatever its source (request, Evict, flush, scrubber or
patrol). A lookup that finds an error in any way has no effect. The slice writes
the row back corrected and makes the lookup again, so a request is answered as
usual, only later. A way with an uncorrectable error is written as POISON
(section 8.2). The kinds of error and what each one sets are listed below.

============== ================================== ==================== ==========
Error          Result                             Counter              Logged
============== ================================== ==================== ==========
single-bit     way corrected, ECC_CE_INFO written CNT_ECC_CORRECTED    no
hard           as a single-bit error, with        CNT_ECC_CORRECTED    DIR_HARD
               ECC_CE_INFO.hard set
uncorrectable  way written as POISON,             CNT_ECC_UNCORRECTED  DIR_UNCORR
               IRQ_STATUS[3] set
============== ================================== ==================== ==========

A hard error is found by the first lookup of a set after its correction, when
the array still shows an error because a cell did not take the corrected value.
That lookup is served from a corrected copy of the row, so a stuck cell does not
stop its set, and the error is reported once for each correction. The slice
keeps two such copies. While both are held, a further corrected row has no
copy, so its next lookup finds the error again and is corrected again, and it
gets a copy once a held set has completed. With more than two sets that hold
stuck cells looked up at once, a lookup can therefore take more than two
attempts, and each attempt counts its corrected ways.

The counters count every way in error. The error log takes at most one event
for each lookup, on channel DIR (section 14.5). It names the lowest way with an
uncorrectable error, or, when the lookup has none, the lowest way with a hard
error. Every uncorrectable error sets IRQ_STATUS[3], also when the log already
holds an error.

A request that misses in a set holding a poisoned way may be a request for the
lost line, whose holders are no longer known. Such a request therefore changes
nothing. It allocates no way, evicts no victim and sends no snoop, and only a
WriteBack or WriteClean writes memory. The answers are listed below, for
requests that the transaction and atomic rules of section 8.3 have not already
answered. A request that hits another way of the set is served as section 8.3
gives.

========================================= ===========================================
Request that misses in the set            Answer
========================================= ===========================================
ReadShared, ReadUnique, Upgrade,          Comp ERR
TxReadShared, TxReadUnique, TxRegRead,
TxRegWrite
Atomic                                    CompDBID, then after the WriteData,
                                          CompData ERR with both beats zero
WriteBack, WriteClean                     CompDBID. A write-back line is reserved, the
                                          data is written to memory and the entry is
                                          unchanged.
Evict                                     Comp OK
DMA read                                  SLVERR, zero data
DMA write                                 SLVERR. The write data does not reach memory.
========================================= ===========================================

A WriteBack or WriteClean in such a set can carry the only current copy of the
lost line, which is why its data is taken. A core that receives Comp ERR keeps
the state it held before the request and sends no CompAck (section 8.4). An
early memory read of a request answered with an error is dropped as for any
failed request.

A poisoned way stays until software flushes it, and must be flushed only after
the steps below, in this order:

1. Every core writes back its dirty lines of this slice and evicts its clean
   ones, and waits for each answer.
2. Software flushes the poisoned way through FLUSH with the set and way from
   ERR_INFO and ERR_ADDR_LO. The flush writes I.

A flush before step 1 has ended reopens the set while caches can still hold the
lost line. A later read of that line would then be served from memory and
recorded as if no core held it. The log names only its first error, so when
ERR_INFO shows overflow or CNT_ECC_UNCORRECTED counts more than one error,
software flushes every way of every set after step 1.

15 Registers
============

15.1 Access
-----------

The registers are reached through APB4 at 32-bit offsets, with ``paddr[1:0]``
ignored. Each access completes with no wait state. A read or write of an offset
that is not in the map is answered with PSLVERR and read data zero. Writes to
read-only registers are ignored without error, and write-only registers read as
zero. Byte strobes are honoured for RW, W1C and WO registers.

15.2 Register map
-----------------

The registers are listed below. Unlisted bits read as zero.

======= =================== ====== ============ ===========================================
Offset  Name                Access Reset        Fields
======= =================== ====== ============ ===========================================
0x000   ID                  RO     0x42484E01   block identifier
0x004   BUILD               RO     build        [7:0] NUM_CORES, [15:8] TRACKERS,
                                                [19:16] log2 WAYS, [23:20] log2 SETS,
                                                [24] SHARER_FMT, [27:25] slice_id
0x008   STATUS              RO     0            [0] init_done, [1] flush_busy
0x00C   POLICY              RW     0            [0] older_wins, 0 selects requester-wins
0x010   SCRUB               RW     0            [5:0] period, the longest gap in cycles
                                                between scrub slots (section 9.5)
0x014   FLUSH               RW     0            [10:0] set, [19:16] way, [31] start
0x018   IRQ_ENABLE          RW     0            [0] error, [1] flush_done, [2] cnt_wrap,
                                                [3] fatal
0x01C   IRQ_STATUS          W1C    0            the same bits
0x020   ERR_INFO            RO     0            [0] valid, [1] overflow, [5:2] code,
                                                [11:6] node, [14:12] channel
0x024   ERR_ADDR_LO         RO     0            address [31:0]
0x028   ERR_ADDR_HI         RO     0            [15:0] address [47:32]
0x02C   ERR_CLEAR           WO     \-           [0] write 1 to clear valid and overflow
0x030   PATROL              RW     0            [15:0] period, the cycles between patrol
                                                visits, 0 for off
0x034   ECC_INJECT          RW     0            [6:0] bit0, [14:8] bit1, [15] double,
                                                [19:16] way, [20] target, [30] done (RO),
                                                [31] armed
0x038   ECC_CE_INFO         RO     0            latest corrected error: [10:0] set,
                                                [15:12] way, [23:16] syndrome, [24] hard,
                                                [31] valid
0x040   CNT_FILLS           RO     0            reads completed with CompData from the
                                                slice or from a forwarding owner
0x044   CNT_RETRIES         RO     0            RetryAck sent
0x048   CNT_LOOKUPS         RO     0            directory lookups
0x04C   CNT_EVICTIONS       RO     0            valid ways evicted or flushed
0x050   CNT_ABORT_CONFLICT  RO     0            cores aborted with cause CONFLICT
0x054   CNT_ABORT_CAPACITY  RO     0            cores aborted with cause CAPACITY
0x058   CNT_ABORT_OTHER     RO     0            other aborts sent, and core Aborts that
                                                ended an ACTIVE transaction
0x05C   CNT_FALSE_CONFLICT  RO     0            aborts caused only by overflow or coarse
                                                groups
0x060   CNT_OVERFLOW        RO     0            entries that set their overflow bit
0x064   CNT_CONTROL         WO     \-           [0] clear, write 1 to clear all
                                                counters
0x068   CNT_ECC_CORRECTED   RO     0            ways corrected, hard errors included
0x06C   CNT_ECC_UNCORRECTED RO     0            ways with an uncorrectable error
======= =================== ====== ============ ===========================================

With slice_id zero, BUILD reads 0x00B44040 in the large build and 0x01A31810 in
the small build.

15.3 Register behaviour
-----------------------

The rules below complete the register map:

- The counters are 32 bits wide and wrap. A wrap sets IRQ_STATUS[2]. A clear
  through CNT_CONTROL takes priority over events in the same cycle. A counter
  counts each event, also when several occur in one cycle.
- CNT_LOOKUPS counts each lookup of a request, an Evict, the scrubber, a patrol
  visit or a flush, including lookups that are replayed or that find a
  directory error, and not the writes of initialization. Far atomics and DMA
  accesses count as requests.
- CNT_FILLS counts reads of cores only, so far atomics and DMA reads are not
  counted. An atomic or DMA access never evicts a way, so it is not counted in
  CNT_EVICTIONS.
- IRQ_STATUS[0] is set by each error event, logged or not. IRQ_STATUS[1] is set
  when a flush completes. IRQ_STATUS[3] is set by each lookup that finds an
  uncorrectable directory error. A W1C clear and a set in the same cycle leave
  the bit set. ``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is
  set.
- A write of FLUSH with start = 1 starts a flush of the entry at (set, way). Set
  bits from log2(SETS) and way bits from log2(WAYS) upward are ignored. STATUS
  flush_busy is high until the flush is done, and start reads as flush_busy. A
  FLUSH write while flush_busy is set is ignored.
- A flush of a valid way evicts its entry as in section 8.5. A flush of an I way
  completes at once. A way whose only holder is a speculative writer of an
  aborted epoch holds nothing, so its flush also completes at once and is not
  counted in CNT_EVICTIONS.
- A flush of a poisoned way writes I, completes at once and is not counted in
  CNT_EVICTIONS. Section 14.6 gives the steps that must come before it.
- PATROL.period sets the cycles from one patrol visit to the next. Zero turns
  patrol off, and 1 to 63 count as 64. Patrol visits sets 0, 1, 2 and onward in
  turn and starts again at set 0 after the last set, so a sweep of the
  directory takes SETS periods or more. A visit checks its set as any lookup
  does and changes nothing when it finds no error. A visit that finds an error
  is made again, and patrol moves to the next set only after a visit without
  one. A visit that waits a further full period for a lookup slot takes a slot
  ahead of requests and Evicts. Patrol is off during initialization.
- A write of ECC_INJECT with armed = 1 arms an injection with the fields
  written and clears done. The next row write of the directory, from any source
  and not of initialization, then flips, in the 72-bit codeword {check[7:0],
  slot[63:0]} of way W, bit bit0 and, when double is set, also bit bit1. Bit
  index i below 64 is bit i of the slot, and 64 to 71 is check bit i-64. W is
  the way that the write targets when target = 1 and the write has a target
  way, which is the case for a request that writes an entry, and otherwise the
  way field. armed then clears and done is set. A flip injected into the write
  of a corrected row is not a hard error (section 14.6). The next attempt of
  the lookup finds it as a new error, which for a single flip is a single-bit
  error. In the proof build, whose format 0 slot is 73 bits wide, indices 0 to
  63 name slot bits 0 to 63 only.
- ECC_CE_INFO is written by every lookup that corrects a way, with the lowest
  way that it corrected or found with a hard error and that way's syndrome, so
  the latest corrected error replaces any earlier one. hard is set when the
  lookup found a hard error. valid stays set until reset.
- CNT_ECC_CORRECTED and CNT_ECC_UNCORRECTED count every way in error of each
  lookup, so one lookup can add more than one.
- A POLICY write applies as section 9.2 gives.

15.4 Register header
--------------------

The C header ``bhn_regs.h`` in the ``sw`` folder gives each offset, each field
as a mask and shift, and the ID value, for software that drives the block.

16 Performance
==============

The slice must meet the targets below.

=================================================== ==========================
Target                                              Value
=================================================== ==========================
Line fills per cycle, large build                   at least 0.45
Line fills per cycle, small build                   at least 0.17
Line fills per cycle with patrol, large build       at least 0.45
Line fills per cycle with patrol, small build       at least 0.17
Abort on SNP after the deciding lookup              as section 9.7 gives
=================================================== ==========================

The fill rates hold under the conditions below, and the fill-rate tests of
``make test`` measure them under exactly these conditions. The rates with
patrol hold under the same conditions with PATROL at its shortest period of 64
cycles and no directory error.

- The memory answers a read with its first R beat 120 cycles after the AR
  handshake and the second in the next cycle, accepts an AR and a W beat in each
  cycle, and answers a write 120 cycles after its last W beat.
- A flit takes 4 cycles between a core and the mesh port of the slice, in each
  direction. Credits are exchanged between the slice and that port, which uses a
  credit in the cycle after the pulse, and which gives the slice 16 credits on
  each transmit channel.
- A core sends its next read in the cycle after the last beat of a fill arrives.
- Reads go to distinct lines, and there are no conflicts and no transactions.
- Core caches are small enough that every fill displaces a clean line by Evict.
- Each core keeps two reads outstanding.
- The rate is the number of fills completed in a window divided by the length
  of the window in cycles. The window opens when a fifth of the test's reads
  have completed, closes when four fifths have, and spans at least 2,000 cycles.

With two reads per core the large build offers 128 reads to 64 trackers and
64 request-queue entries, and the small build 32 reads to 24 trackers and 8
entries, so no read is retried. Fairness under retry is tested separately, with
more requests than places.

Unbroken inbound write data adds at most 1 cycle to the CompDBID of a far
atomic and at most 6 cycles to each far atomic and DMA access. The slice
executes these accesses one at a time, so a DMA write alone in the slice has its
B response at most 6 cycles later than without that data, and inbound data
cannot hold back a far atomic or DMA write without bound. The 1 cycle is the
wait of the operand's steering behind a write-back reservation. The 6 cycles are up to 4
cycles in which the access's line operation gives way to inbound DAT, and the
at most two cycles of section 5.1 in which it then keeps a DAT flit in its
receive slot. The steps are given in the Bayburt-HN Microarchitecture, sections
8.2 and 11.7.

17 Implementation status
========================

Every feature of this specification is built in all three builds, so check 3
of section 14.1 never fails and the slice never answers NOTSUP. The features are
listed below with the modules that build them and the top-level tests that
exercise them.

=============================== ======================== =====================================
Feature (section)               Modules                  Tests
=============================== ======================== =====================================
Reset and initialization (4)    ``bhn_maint``,           ``reset_first_cycle``, ``reset_mid``
                                ``bhn_ingress``
Mesh channels and flits (5, 6)  ``bhn_ingress``,         ``reset_first_cycle``,
                                ``bhn_egress``           ``tx_snp_starve``
Reads, Upgrade, WriteBack,      ``bhn_tracker``,         ``read_grant``, ``owned_read``,
WriteClean and Evict (7, 8.3)   ``bhn_dir_decide``,      ``ru_sharers``, ``upgrade``,
                                ``bhn_evict_queue``,     ``writeback``, ``writeclean``,
                                ``bhn_snoop``            ``evict``
CompAck locking (7.4, 8.5)      ``bhn_ack_table``,       ``compack_overtake``, ``ack_race``,
                                ``bhn_tracker_retire``   ``locked_ways``
Far atomics (7.6)               ``bhn_xfer_lineop``,     ``atomic_ops``, ``atomic_one_line``,
                                ``bhn_atomic_alu``       ``atomic_tx``
Sharer formats (8.2)            ``bhn_sharer_enc``,      ``upgrade_coarse``, ``overflow_spec``
                                ``bhn_sharer_dec``
Victims and back-invalidation   ``bhn_dir_victim``,      ``dir_evict``, ``evb_full``
(8.5)                           ``bhn_evict_buffer``
Transaction table and epochs    ``bhn_tx_table``,        ``tx_begin_after_abort``,
(9.1, 9.3)                      ``bhn_tx_record``,       ``epoch_once``
                                ``bhn_dir_resolve``
Conflicts and policies (9.2)    ``bhn_conflict_arb``     ``policy_matrix``, ``policy_nontx``,
                                                         ``policy_change``, ``timestamp_wrap``
Overflow (9.4)                  ``bhn_sharer_enc``,      ``overflow_spec``,
                                ``bhn_conflict_arb``,    ``overflow_reader_owner``,
                                ``bhn_dir_decide``       ``overflow_outsider_owner``
Scrubber and TxBegin hold (9.5) ``bhn_scrubber``,        ``scrub_hold``,
                                ``bhn_spec_set_map``     ``short_transactions``,
                                                         ``ecc_scrub_pass``
Aborts and causes (9.6)         ``bhn_tx_engine``,       ``tx_capacity``,
                                ``bhn_tx_abort``         ``abort_late_grant``,
                                                         ``abort_ignored``
Abort latency (9.7)             ``bhn_tx_engine``        ``abort_latency``
Requests that meet (10)         ``bhn_tracker_cam``,     ``park_order``, ``wb_race``,
                                ``bhn_tracker_entry``    ``commit_abort_race``,
                                                         ``atomic_own_abort``
Retry and credit grants (11)    ``bhn_tracker_alloc``,   ``retry``, ``fairness``,
                                ``bhn_req_queue``,       ``retry_storm``
                                ``bhn_grant_queue``
Memory port (12)                ``bhn_mem_port``,        ``raw_wot``, ``mem_write_order``,
                                ``bhn_write_order``,     ``mem_read_burst``
                                ``bhn_wb_buffer``
DMA port (13)                   ``bhn_dma_port``,        ``dma_read_basic``,
                                ``bhn_dma_table``,       ``dma_write_basic``,
                                ``bhn_dma_resp``,        ``dma_partial_merge``, ``dma_ids``,
                                ``bhn_dma_check``        ``dma_places``, ``dma_vs_tx``
Errors and error log (14)       ``bhn_ingress``,         ``malformed``, ``axi_err``,
                                ``bhn_snoop``,           ``err_units``, ``dma_errors``,
                                ``bhn_regs``             ``snoop_unexp_rsp``
Directory errors and poisoned   ``bhn_secded``,          ``ecc_correct_fields``,
ways (8.2, 14.6)                ``bhn_dir_ecc``,         ``ecc_correct_sources``,
                                ``bhn_dir_pipe``,        ``ecc_stuck_bit``,
                                ``bhn_dir_ways``,        ``ecc_poison_answers``,
                                ``bhn_dir_decide``       ``ecc_poison_writeback``,
                                                         ``ecc_recovery``, ``ecc_random``,
                                                         ``ecc_store_pressure``,
                                                         ``ecc_store_churn``,
                                                         ``ecc_store_patrol``,
                                                         ``ecc_store_flip``,
                                                         ``ecc_store_flip_stuck``
Registers and interrupt (15)    ``bhn_regs``             ``regs``, ``ecc_regs``
Flush (15.3)                    ``bhn_maint``            ``flush_idle``, ``flush_states``,
                                                         ``flush_busy``
Patrol and error injection      ``bhn_patrol``,          ``patrol_visit``,
(15.3)                          ``bhn_maint``,           ``ecc_correct_fields``
                                ``bhn_dir_ecc``
Fill rate (16)                  ``bhn_top``              ``fill_rate``, ``fill_rate_patrol``
=============================== ======================== =====================================

The RTL uses four freedoms that the specification allows. It serves one far
atomic or DMA access at a time (section 16). When every place is reserved for
granted requests that wait on REQ behind their cores' new requests, it retries
each new request until the granted requests arrive (section 11, test
``retry_storm``). A core Abort that arrives while the lookup of the core's far
atomic is in progress leaves the atomic answered Comp FAIL with no Abort of
cause ATOMIC (section 10, test ``atomic_own_abort``). When an AW error and an AR
error of the DMA port occur in one cycle, the read's event is dropped from the
error log with the overflow bit set (section 14.5).

18 Protocol models
==================

The protocol was model-checked in Murphi before its RTL was written, and
``make model`` runs the two models. The message model covers two cores, one
line per run, the home slice and a second slice that answers each Commit as
committed or aborted. Every message can overtake every other one, and a message
that a state does not expect is an error. It checks snoop-filter coverage,
single writer or many readers, data against a golden value, read and write set
coverage, conflict detection between live transactions and the older-wins
order, and that the system can always drain. The pipeline model covers D0 to D3
cycle by cycle with two trackers, the hazard CAM, locked ways, the eviction
buffer, the ack table, the Evict queue, the early memory read and the Commit
window, and checks coverage, data versions and deadlock.

The message model also has far atomics and a DMA agent with reads, full-line
writes and partial writes. They are checked with one line and two cores, one
plain and one transactional, which is the smallest size at which an atomic or
a DMA access meets both a core and a live transaction. An atomic is modelled as
an increment of the line's value with an abstract operand, and a partial DMA
write as a change that depends on the old value, so the model catches an
operation on stale data as well as stale data returned. A transactional core
sends atomics inside its transaction, so the model also covers the Comp FAIL
and the ATOMIC abort of section 7.6.

The models leave out the parts listed below.

- The message model runs one line at a time, with one speculative pointer per
  entry, so the large-build pointers and coarse mode are not modelled.
- Neither model has the request queue, retry, credit grants, errors or reset.
  The message model has no directory eviction, and the pipeline model has no
  far atomics or DMA.
- Far atomics and DMA accesses beside a live transaction are checked in
  separate runs, because the run with both took longer than five minutes, and
  together only with two plain cores.
- The DMA agent keeps at most one access per line, so the response order per
  AXI ID, the DMA_ENTRIES limit, the wait in the grant queue, exclusive
  accesses and narrow transfers are not modelled. The line operations run in
  a step each, so the one-at-a-time engine and its wait behind inbound DAT are
  not modelled.
- The pipeline model is explored to a depth of 30 steps only, with one set of
  two ways, so bank choice is not exercised. Memory writes complete at once,
  so write ordering is not exercised.

The rules that the models forced are stated in this specification, in the
sections listed below. The rules that concern the microarchitecture (a woken
request rechecks its line, no second memory read while a dropped read is
outstanding, a tracker keeps its lock while the ack table is full) are stated
in the Bayburt-HN Microarchitecture, section 4. Each counterexample that the
models found is kept as a scenario for a directed test.

========== ======================================================================
Section    Rule
========== ======================================================================
7.4        A CompAck can arrive before the forwarding owner's SnpResp and is
           accepted.
8.4        A core serves no load or store from a line after sending WriteBack.
8.4        A core holds snoop responses on speculatively written lines from
           Commit until every slice has answered.
8.4        A core keeps its copy when its TxRegRead or TxRegWrite is answered
           Comp FAIL.
9.1        A core sends TxBegin only when no request of the previous transaction
           is outstanding and any self-abort has been answered.
9.1, 9.6   Each transaction advances the epoch once at each slice, and Abort
           carries the epoch it kills.
9.1, 10    An abort decided by a lookup that read the live map before the Commit
           arrived wins over the Commit.
9.2        The older-wins compare agrees with the true begin order while live
           transactions start less than 2^31 ticks apart.
9.4        A new single owner that was a holder keeps its reader bit when
           overflow clears.
9.4        A core self-aborts before it Evicts a line of its live read or write
           set.
9.6        On abort a core discards lines registered for a speculative write,
           including late grants.
========== ======================================================================
