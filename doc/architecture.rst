==============================
Bayburt-HN Microarchitecture
==============================

1 Design
========

The slice is built around a four-stage directory pipeline, which decides one
request per cycle, and a pool of request trackers, each of which carries one
request from its arrival to its last message. A request enters from the mesh
through ingress, takes a tracker and looks the directory up once. The lookup
writes the final entry at once and returns to the tracker the work that
remains, which is the snoops to send, the source of the data (memory or an
owner) and the answer to give. The tracker runs this work through the snoop
unit, the direct-transfer unit and the memory port, and frees when its last
message has left. The behaviour at the ports is given in the Bayburt-HN
Interface Specification.

The units and their connections are shown below.

.. code-block:: text

        REQ RSP DAT in                                         SNP RSP DAT out
              |                                                       ^
        +-----v------+     +--------------+     +------------------+  |
        | ingress    |---->| tracker      |<--->| directory        |  |
        | decode     |     | hazard CAM   |     | pipeline D0..D3  |  |
        | checks     |     | ack table    |     | sharer encoding  |  |
        +------------+     | grant queue  |     | conflict arbiter |  |
                 |         +--------------+     +------------------+  |
                 |            |    |   |           ^    |      |      |
                 +------------|----|---|-----------+    |      |      |
              Evict queue     |    |   |                v      |      |
                          +---v--+ |   |  +-------------+ +----+---+  |
                          |snoop | |   |  | maintenance | | egress |--+
                          |evict | |   |  | registers   | +--------+
                          |buffer| |   |  +-------------+      ^
                          +------+ |   |                       |
                                   v   v                       |
                          +---------+ +-----------------+ +----+--------+
  AXI4 slave <----------->| DMA port| | direct transfer |<-| memory port |<--> AXI4
                          +---------+ | line buffer     |  | WB buffer   |    master
                                      +-----------------+  +-------------+

Each unit consists of one or more modules, as listed below.

==================== ====================================== =================================================
Unit                 Modules                                Function
==================== ====================================== =================================================
Ingress              ``bhn_ingress``                        receive buffers, credit return, decode, request
                                                            checks, error completions
Egress               ``bhn_egress``                         transmit credit counters, arbitration, output
                                                            registers for SNP, RSP and DAT
Tracker              ``bhn_tracker``, ``bhn_tracker_*``,    request queue, tracker entries, hazard CAM, retry
                     ``bhn_req_queue``,                     and grants, oldest-first issue, per-entry
                     ``bhn_ack_table``,                     sequencing, CompAck locks
                     ``bhn_grant_queue``,
                     ``bhn_age_matrix``
Directory pipeline   ``bhn_dir_pipe``, ``bhn_dir_ways``,    stages D0 to D3, interlocks, locked ways, D2
                     ``bhn_dir_decide``,                    decision, victim choice, Evict handling, scrub,
                     ``bhn_dir_victim``, ``bhn_plru``,      patrol and flush lookups, speculative set map,
                     ``bhn_evict_queue``,                   check bits, correction, corrected-row store,
                     ``bhn_spec_set_map``,                  poisoned ways, error injection
                     ``bhn_dir_ecc``, ``bhn_secded``
Sharer encoding      ``bhn_sharer_dec``,                    entry decode and encode, holder and speculation
                     ``bhn_sharer_enc``,                    vectors, coarse conversion, stale bits, overflow
                     ``bhn_dir_vectors``,
                     ``bhn_dir_resolve``
Conflict arbiter     ``bhn_conflict_arb``                   conflict sets, policies, timestamp compare
Abort engine         ``bhn_tx_engine``, ``bhn_tx_table``,   transaction table, epochs, live and dead maps,
                     ``bhn_tx_record``, ``bhn_tx_rsp``,     commit window, Abort messages, TxBegin hold
                     ``bhn_tx_abort``
Scrubber             ``bhn_scrubber``                       visits of marked sets, scrub passes
Snoop unit           ``bhn_snoop``, ``bhn_evict_buffer``    snoop flits, owed responses per target,
                                                            eviction buffer and back-invalidation
Direct transfer      ``bhn_xfer``, ``bhn_xfer_lineop``,     line buffer, steering of inbound data,
                     ``bhn_atomic_alu``                     outbound CompData, operand array, line
                                                            operations of far atomics and DMA accesses
Memory port          ``bhn_mem_port``, ``bhn_mem_read``,    AXI4 master, pending reads, write issue,
                     ``bhn_mem_write``, ``bhn_wb_buffer``,  write-back buffer, write ordering table
                     ``bhn_write_order``
Maintenance          ``bhn_maint``, ``bhn_patrol``          initialization, flush sequencing, patrol
Registers            ``bhn_regs``                           APB4 registers, error log, counters, interrupt
DMA port             ``bhn_dma_port``, ``bhn_dma_check``,   AXI4 slave, address checks, transaction entries
                     ``bhn_dma_table``, ``bhn_dma_resp``    with their line buffers, response order per ID
RAM wrappers         ``bhn_ram_sp``, ``bhn_ram_1r1w``       the only place a macro is named
Common               ``bhn_fifo``, ``bhn_popcount``         FIFO and population count, used by several units
==================== ====================================== =================================================

``bhn_top`` instantiates the units and computes the derived sizes, such as
``INIT_ROWS``. The round-robin arbiters ``bhn_tracker_arb`` and
``bhn_tracker_arb2`` also serve the snoop unit and the memory port.

2 Clock, reset and initialization
=================================

The slice has one clock and one synchronous active-low reset, and APB runs on
the block clock. Control state is reset and array contents are not, so the
directory and pseudo-LRU arrays are cleared after reset by a sequencer in
``bhn_maint``. The sequencer drives ``init_active`` and the row counter
``init_row``. While ``init_active`` is high, the pipeline takes no lookup,
writes zero entries to row ``init_row`` of each directory bank and zero check
bits to the same row of its check array, and writes the initial value to
pseudo-LRU row ``init_row``, each only while that row exists. The check bits of
a zero slot are zero (section 5.5), so no encoder is needed for these writes.
Initialization also empties the corrected-row store.
The sequencer stops after ``INIT_ROWS`` rows (Bayburt-HN Interface
Specification, section 4.2). ``init_done`` is the registered inverse of
``init_active``. It enables the REQ credits in ingress and the address
channels of the DMA port, and it is visible in STATUS.

The source arbitration of the pipeline and the scrubber each read a registered
copy of ``init_active``, because ``init_active`` itself drives every array input
multiplexer. They see the end of initialization one cycle later, in the cycle
in which ``init_done`` rises.

2.1 Registers without reset
---------------------------

Every valid bit, state, count and pointer is reset. The registers without reset
hold only data, such as flit and request fields, pipeline stage fields, queue
and table storage, captured error details and line data. Each is written no
later than the valid bit, state or count that qualifies it, and is read only
while that qualifier is set, so its value from before the first write is never
used.

``make gatesim`` holds the reset for 8 cycles with every other input unknown
and reports the registers that are still unknown. In the small build's
synthesized netlist (``make pnr``) the reset testbench finds 27,689 of the
37,963 register bits unknown, in 875 registers. The reset check of synthesis
counts 27,689 bits in 717 registers, counting only bits on which an output
depends. It propagates unknown values more pessimistically than the cell
models do, so it also counts stage fields that the simulation resolves, such as
the D3 decision fields of the directory pipeline.

The registers without reset of the small build are listed by unit below, with
the bits that the reset testbench finds unknown in the synthesized netlist and
the reset registers that qualify them.

==================== ====== ============================================= ==========================================
Unit                 Bits   Registers without reset                       Qualified by
==================== ====== ============================================= ==========================================
Ingress              1,987  REQ and DAT receive buffers, error            buffer and queue counts,
                            completion queue, dispatch fields             ``disp_dest_reg``,
                            (``disp_*``), error details (``err_*``),      ``err_valid_reg``, ``rsp_valid_reg``
                            RSP flit
Egress               433    SNP, RSP and DAT output flits                 ``snp_valid_reg``, ``rsp_valid_reg``,
                                                                          ``dat_valid_reg``
Tracker              4,092  entry fields (address, tag, source, class,    entry state (one-hot, reset to free),
                            atomic operation, way, write-back line,       queue counts and head valid,
                            snoop targets and operation, grant, response  ``last_write_reg``, ``offer_valid_reg``,
                            operation, status and state), request queue   ``owe_core_reg``, DMA select,
                            head, bypass and flop array, retry and grant  ack table valid bits, ``cack_valid_reg``,
                            queue storage, issue set, DMA request word,   ``comp_valid_reg``, error valid bits,
                            owed place, ack table lines, CompAck and      ``snd_hold_valid_reg``,
                            retire IDs, response flit, error details,     ``steer_valid_reg``
                            send holding fields, steer IDs
Directory pipeline   2,048  D1 to D3 stage fields (address, request tag,  ``d1_valid_reg``, ``d2_valid_reg``,
                            fill way, bank select, pseudo-LRU row, D2     ``d3_valid_reg``, ``d3_flush_reg``,
                            decode and compare results, D3 decision),     Evict queue and re-offer counts,
                            timestamps of the conflict arbiter, flush     store entry valid bits, pending
                            set bits, Evict queue and re-offer storage    flags of the speculative set map
                            and head registers, corrected-row store
                            sets and rows, pending sets of the
                            speculative set map
Snoop unit           726    snoop command fields (``cmd_*``),             ``cmd_valid_reg``, ``done_valid_reg``,
                            completions, response flit, select and        ``evs_done_valid_reg``,
                            responder, error details, snoop FIFO          ``rsp_valid_reg``, ``err_valid_reg``,
                            storage, eviction buffer line, targets,       FIFO count, eviction buffer entry state
                            holder count, write-back line and its         and its steer, release and end valid bits
                            steer, release and end IDs
Direct transfer      5,846  inbound DAT flit and select, outbound send    ``din_valid_reg``, ``snd_valid_reg``,
                            and pending fields, steering write-back       ``pend_valid_reg``, ``st_valid_reg``,
                            lines, completion fields, output FIFO         ``done_valid_reg``, FIFO count,
                            storage, line operation fields, beats and     ``op_valid_reg``, ``x_valid_reg``,
                            ALU registers, operand array                  ``y_valid_reg``, ``rd_valid_reg``
Memory port          8,609  AR, R and B fields, memory read and pending   ``ar_valid_reg``, ``r_valid_reg``,
                            read lines and IDs, reservation match flags,  ``b_valid_reg``, ``mrd_valid_reg``,
                            read line buffer, commit line, write data     ``pend_valid_reg``, reservation valid
                            FIFO and queue, W pending beat and slots,     bits, ``commit_valid_reg``, FIFO counts,
                            write-back buffer addresses and lines,        ``w_pending_reg``, ``w_full_reg``,
                            write-order lines and IDs, error, hold and    write-back and write-order valid bits,
                            moved lines                                   ``err_valid_reg``, ``hold_valid_reg``,
                                                                          ``moved_valid_reg``
DMA port             3,443  AW and AR holding registers, entry fields,    ``aw_hold_valid_reg``,
                            strobes and line data, request order queue,   ``ar_hold_valid_reg``, entry
                            R and B response slots and the R entry, W     ``valid_reg``, ``order_count_reg``,
                            order FIFO storage, error address copies and  ``r_count_reg``, ``r_busy_reg``,
                            their selects                                 ``bvalid_reg``, FIFO count,
                                                                          ``err_valid_reg``
Abort engine         383    transaction record tags and status, Abort     ``imm_valid_reg``, ``def_valid_reg``,
                            and response output fields, AbortAck source,  ``out_valid_reg``, ``aack_valid_reg``,
                            error details                                 error valid bits
Maintenance          15     flush set, way and eviction buffer entry      flush ``state_reg``
Scrubber             10     spare set                                     ``spare_valid_reg``
Registers            97     error log input, latest corrected error,      ``err_in_valid_reg``, ``ecc_valid_reg``,
                            copy of ``slice_id``                          and ``slice_id`` is static
==================== ====== ============================================= ==========================================

Some of these registers have the names of control registers but hold data, as
listed below.

============================================ ==============================================================
Register                                     Content
============================================ ==============================================================
``rsp_state_reg`` (tracker entry)            coherence state that the response grants
``snd_state_reg``, ``pend_state_reg``        state field of an outbound CompData flit
(direct transfer)
``count_reg`` (eviction buffer)              holder count of the entry, which tells the snoop unit at launch
                                             whether the entry has a target
``d3_snp_valid_reg`` (directory pipeline)    D3 result that the request needs snoops
``order_reg`` (DMA port)                     entry numbers in the request order queue
``err_aw_reg``, ``err_ar_reg`` (DMA port)    which copy of a held address the error address shows
``ar_new_reg`` (memory read)                 which of the two AR address registers ARADDR shows
``r_entry_reg`` (DMA response)               entry of the read burst in progress
``last_addr_reg`` (request queue)            array address of the last write, for the read bypass
``place_reg`` (grant queue)                  places held in the queue
``placed_reg``, ``write_reg`` (DMA table)    attributes of the transaction in the entry
============================================ ==============================================================

The large build has the same kinds of register. Its request queue, operand
array and write-back buffer lines are macros, and it adds the registered tile
select of the pseudo-LRU wrapper, which follows each read. In the large build
the synthesized netlist's reset testbench finds 33,739 unknown bits in 1,740
registers and the reset check counts 33,739 bits in 1,410 registers (``make
pnr``).

3 Request flow
==============

Decode takes each REQ flit from its receive buffer and applies the checks of
the Bayburt-HN Interface Specification, section 14.1, in order. A request that
fails a check is answered through a small error completion queue, so the REQ
head is not held while the answer waits for RSP credit. A good request goes to
one of the consumers below, and the REQ head waits until its consumer takes it.

=================== ==================================================================
Consumer            Requests
=================== ==================================================================
Tracker             every request that needs a place, with its request class, and
                    CreditReturn on a port of its own
Evict queue         Evict
Abort engine        TxBegin, Commit and Abort
=================== ==================================================================

Inbound RSP is never held, and inbound DAT is held only by the line operations
of section 8.4. SnpResp goes to the snoop unit, CompAck to the tracker,
AbortAck to the abort engine, and every DAT flit to the direct-transfer unit.

The tracker allocates an entry, checks the line against its other holders and
starts the memory read early where it can. It offers its oldest ready entry to
the pipeline, which looks the request up once and returns the result from D3.
The entry then sends snoops through the snoop unit, reserves write-back space,
requests memory data and sends the answer, and it frees when the last outbound
beat has left. A request that needs CompAck then moves to the ack table, which
keeps the line locked until CompAck arrives.

The DMA port is a second source of requests. It checks each AXI transaction,
keeps it in one of its entries and collects its write data. It then asks the
tracker for a place with class DMA read or DMA write, its entry index as tag
and source zero. From there a DMA access runs through the tracker and the
pipeline like a core request, and the direct-transfer unit returns its data or
merges its write. A far atomic arrives on REQ and takes the same path with
class atomic.

4 Tracker
=========

4.1 Allocation, retry and grants
--------------------------------

The tracker admits requests by the rule of the Bayburt-HN Interface
Specification, section 11. It keeps one count of used places, covering busy
trackers, request-queue entries and reservations, and compares it with
TRACKERS + RQ_ENTRIES. A request that is taken goes straight to a free tracker
when the request queue is empty, and to the queue tail otherwise.

The request queue holds only the request (class, source, tag, address and
atomic operation) in arrival order. A DMA access carries its entry index in the
tag and its full-line flag in the atomic operation field. The queue is a
one-read one-write array in the large build and flops in the small and proof
builds. Its head entry is held in a register, so the read latency of the array
stays hidden. While a tracker is free and the queue is not empty, the head is
allocated into it within one cycle, through the same hazard CAM and early-read
logic as a direct allocation. The queue takes a new tail in the cycle in which
its head leaves. The head register loads in every cycle in which it is free,
so its source is chosen by registers alone, and its data are read only while it
is valid. The array count is stepped by an AND-OR of its values one up, one
down and unchanged, each formed from the count register, because the push is
decided late in the cycle. A request that finds the storage full while a tracker is
freeing waits at the REQ head for one cycle, and is never retried while a place
is free and unreserved (Bayburt-HN Design Review, row 27).

A request is allocated into the lowest-numbered free tracker. That tracker is
chosen a cycle ahead. The first and second free trackers are found from the
entry states, the allocation of the cycle chooses one of them, and the choice
is registered. The tracker retiring in the same cycle is registered too and
takes the place of the choice when its number is lower. The allocation
decision therefore waits for no search over the entries.

A granted request uses a reservation of its core and enters the request queue,
or a free tracker when the queue is empty. A granted request whose core holds
no reservation is answered Comp ERR. Retry and error answers wait in an answer
queue of four entries, so the tracker keeps taking requests while answers wait
for RSP credit.

The grant queue has one slot per core and keeps the count of grants owed to
each core. A core joins the queue in the cycle after its RetryAck leaves, so a
CreditGrant never overtakes the RetryAck that it answers. When a place frees,
or a reservation is returned, while the grant queue is not empty, the place is
reserved for the head and a CreditGrant is queued in a two-entry grant output.
The head's count drops by one, and the head moves to the tail if it is still
owed a grant. Every take writes the head's core into the slot that it would
take at the tail, and the tail moves over that slot only when the head is put
back. The slot is otherwise free and is never read, so the requeue decision
drives no slot of the table. The slot data come from copies of the head and
owing-core registers, and the place count is stepped as the request queue's
count is. A core that is owed a grant is therefore served before
NUM_CORES - 1 takes of other cores from the queue. Each take needs a free
unreserved place and room on RSP, so the wait in cycles depends on trackers
freeing and on cores using or returning their reservations.

A grant is ready when the grant queue has a head, a place is free and
unreserved, and the grant output has room. It is decided only while the answer
queue is empty, and grants leave ahead of answers, so the order of RetryAck and
CreditGrant on RSP matches the grant queue. In the cycle after a grant is ready
the tracker takes no request from REQ, so the answer queue drains and the grant
is decided after at most four answers have left. Without this hold, a request
arriving in every cycle would be retried because a grant is owed, the answer
queue would never empty, and every grant would wait until REQ fell quiet
(Bayburt-HN Design Review, row 41). The hold is a register, so it adds no path
from the grant queue to REQ acceptance. During a run of grants REQ stays held
until every free place is reserved. Only granted requests lose time to this,
because any other request taken then would be retried.

The DMA port offers one request at a time and holds it until it is taken. It
is taken under the same rule as a core request without a grant. Otherwise the
port waits beside the grant queue with a count of the cores queued ahead of it,
which each take from the queue head lowers by one. A head that goes back to the
tail goes behind the port, so the count gives the port an exact place in the
queue. Once the count is zero, the next freed place is reserved for the port,
its waiting request is taken with that reservation, and no CreditGrant is
sent. The port waits beside the queue so that the queue tables stay a power of
two deep. One request is allocated per cycle, and the REQ head and the DMA port
take turns when both wait, so neither can hold the other off (Bayburt-HN Design
Review, row 26). The allocation fields are selected by registers alone. In the
DMA port's turn only its request goes straight to a tracker, and a granted REQ
request taken in a turn that the port cannot use enters the empty request queue
and is allocated one cycle later.

4.2 Hazard CAM and parking
--------------------------

At allocation the new line address is compared with all valid trackers, all
ack-table entries, all eviction-buffer entries and the eviction insertion of the
same cycle. A match parks the new entry behind the youngest holder of the line,
so the entries of one line form a chain in arrival order, and at most one of
them is active. When the active entry frees into the ack table, its waiter
waits on the ack-table entry instead. When it frees without an ack-table entry,
or the ack-table entry or eviction entry ends, the waiter wakes and becomes
ready for the pipeline. A waiter never proceeds while a tracker, an ack-table
entry or an eviction entry still holds its line, because a request that snooped
a requester still waiting for its data would break the CompAck lock.

Each holder is compared with the lines of all three allocation sources (the
request-queue head, the DMA port's request and the REQ request), and the
result of the selected source is taken, so the source select does not delay
the compare. The holder that the search finds is registered once for the
whole tracker. A new entry reads the registered holder in the cycle after its
allocation and keeps its own copy from then on, so the search result does not
load a register in every entry. Only the park decision reaches the entries in
the allocation cycle.

When a line enters the eviction buffer at D3, it is also compared with each
tracker entry that has not yet passed D3. A matching entry drops its early
memory data, parks behind the eviction entry and reads memory again after it
wakes. This closes the race in which a miss evicts a line after a read of that
line was allocated but before its lookup (Bayburt-HN Design Review, row 14).

4.3 Early memory read
---------------------

A read whose line is idle at allocation requests its memory read at once,
beside the lookup, with ARID equal to the tracker number. The early data is
dropped when an owner supplies the line, when the request is an upgrade or
registration, when it fails, when it is replayed, or when its line enters the
eviction buffer before it has passed D3. It is read again behind the write when
a snoop brings dirty data. An entry that parked or was replayed reads memory
only after its lookup says that data comes from memory. Far atomics and DMA
accesses never read early. An entry never frees, and never issues a second
read, while a read is outstanding, so a line-buffer slot is never written by a
stale read.

4.4 Sequencing
--------------

Each entry runs its own sequencer, so entries progress independently. Its state
is one-hot, and each state bit is formed from the transitions into and out of
its own state, so a late grant or completion reaches only the bits of its state
and of the states it may enter. The data-send grant and the send completion
are the latest of these, and they are applied after all other transitions, as
a final override of the bits that they change. Shared resources (pipeline issue, snoop
commands, memory reads, write-back reservations, data sends, RSP output and
ack-table insertion) are granted by arbiters. Pipeline issue is oldest first
through an age matrix, and the other arbiters are round robin. The age matrix
makes the tracker that may be allocated the youngest whether or not it is,
which leaves the order of the busy entries alone. It registers that tracker
and applies it to its order bits a cycle later, and the issue choice reads the
order with the registered tracker already applied, so the choice is the same
as with an immediate update. The issue offer
is chosen a cycle ahead among the ready entries whose bank D3 will not write,
and is registered with its valid flag. A chosen entry that parks in that cycle
is not offered. The pipeline accepts or refuses the offer as section 5.2
describes.

The sequence that follows each D3 result is listed below.

================================ ==============================================================
D3 result                        Sequence
================================ ==============================================================
Replay                           Drop early data and become ready again.
WriteBack or WriteClean accepted Reserve a write-back line, steer the dbid tag to it, send
                                 CompDBID, wait for the data, free.
WriteBack or WriteClean refused  Send Comp OK, free.
Upgrade or registration fails    Send Comp FAIL, free.
Snoop needed                     If the owner may be dirty, reserve and steer a write-back line
                                 first. Send the snoop command and wait for all responses and
                                 any dirty data. Release the write-back line if no data came.
Upgrade granted                  After any snoop, send Comp OK state E, then free into the ack
                                 table.
Read                             If the owner forwarded, the requester already has its data.
                                 Otherwise use the early data or read memory now, send
                                 CompData and wait until both beats have left. In either case
                                 count a fill and free into the ack table.
Far atomic fails                 Send Comp FAIL, free.
Far atomic                       After any snoop, read memory, steer the tag as an operand and
                                 send CompDBID. Once the read and the operand are in, reserve a
                                 write-back line, ask for the line operation and free when it
                                 is done.
DMA write                        After any snoop, read memory unless the write covers the whole
                                 line, reserve a write-back line once the read is in, ask for the
                                 line operation and free when it is done.
DMA read                         After any snoop, read memory, ask for the line operation and
                                 free when it is done.
================================ ==============================================================

A line operation's write-back line is reserved only after the entry's own
memory read is in, because the memory port holds a read while a write-back line
of its line is reserved, and an earlier reservation would deadlock the entry.

The tracker accepts a CompAck for a request that is still active, because a
forwarding owner's SnpResp can arrive after the requester's CompAck. Such an
entry frees without taking an ack-table entry.

4.5 Ack table and locks
-----------------------

The ack table holds the core, line, set and way of each request that waits
for CompAck. A tracker that ends while the ack table is full keeps its entry and its
lock until an ack-table entry frees. Each tracker that has passed D3 and each
ack-table entry exports its set and way as a lock. The pipeline builds a
locked-way mask from them, and a locked way is never chosen as a victim or
flushed. The lock closes the race in which a victim is chosen while its line
still waits for CompAck (Bayburt-HN Design Review, row 2).

Two retire arbiters run side by side, one over every entry ready to end and one
over those that take no ack-table entry. A registered room flag of the ack
table picks which grant is used, so no late signal of the ack table reaches the
state logic of the entries. A CompAck match is registered, and its ack-table entry
ends one cycle after the CompAck.

An entry that asks to retire keeps its request until it is granted. One of the
two arbiters grants in every cycle with a request, and each arbiter serves a
waiting entry before TRACKERS of its own grants, because its pointer moves only
when its grant is used. An entry that takes no ack-table entry waits in both,
so it is granted within 2 x TRACKERS - 1 cycles of asking. An entry that takes
an ack-table entry waits in the first arbiter only and is granted within
TRACKERS cycles in which the ack table has room, so its wait in cycles also
depends on CompAcks freeing ack-table entries.

5 Directory pipeline
====================

5.1 Stages
----------

The pipeline looks up one request per cycle in four stages. The work of each
stage is listed below.

===== ==================================================================================
Stage Work
===== ==================================================================================
D0    Choose the source. Drive the directory bank and pseudo-LRU read addresses. Start
      the requester's older-than vector (conflict arbiter).
D1    Array data returns. Compare tags and decode each way. Form the syndrome of
      each way. Look up each pointer in the live map. Count sharers per way. Build
      the locked-way mask. Finish the older-than vector. Select the hit entry and its
      holders, state and flags.
D2    Select the live readers and writer of the hit way. Make the directory decision and the
      conflict decision. Choose a victim on a miss that allocates. Check the eviction
      buffer space. Decide the cancel and correct each way.
D3    Encode and write the next entry, or the corrected row after a cancel, with
      its check bits, and the pseudo-LRU state. Return the result to the tracker or
      complete the Evict. Insert the victim into the eviction buffer. Form the
      abort cores and snoop targets from the D2 flags and vectors, and send abort
      requests to the abort engine.
===== ==================================================================================

5.2 Sources and interlocks
--------------------------

Initialization blocks all other sources. After it, the Evict queue head and the
offer of the tracker alternate when both want the slot. An Evict is issued only
when its completion queue has room.

A source is eligible only if its set is not in D1, D2 or D3 and its bank is not
the bank that D3 writes in this cycle. The pipeline exports both, registered,
and the tracker offers its oldest entry whose bank passes. An offer whose set
is busy is refused as if there were no offer, and the tracker offers that entry
again. Because no two lookups of one set are in flight together, the pipeline
needs no bypass, and each lookup reads a row that holds all earlier writes. A
blocked bank makes D0 take another source instead of stalling, so the slot is
lost only when all waiting sources are blocked (Bayburt-HN Design Review, rows
4 and 9).

The flush sequencer, the scrubber and the patrol sequencer take the slots
that the Evict queue and the tracker leave, in that order. Some of their
lookups are urgent and take the next slot that their set allows, ahead of the
Evict queue and the tracker. The order of the sources is listed below.

==== ================================================================================
Rank Source
==== ================================================================================
1    urgent scrub visit, due under the period of the Bayburt-HN Interface
     Specification, section 9.5
2    flush lookup that has waited 7 cycles
3    urgent patrol visit (section 5.9)
4    Evict (a re-offered Evict ahead of the Evict queue head) and tracker, taking
     turns
5    flush lookup
6    scrub visit
7    patrol visit
==== ================================================================================

After a flush lookup that found its way locked, or that was cancelled by a
directory error, the flush sequencer waits 16 cycles before it looks up again.

5.3 Victim choice and replay
----------------------------

A read that misses takes an invalid unlocked way first, then a way whose only
holder died in an aborted epoch. Otherwise it takes the tree pseudo-LRU choice
among the unlocked ways, restricted first to ways with no live speculative bit
and then to the ways with the fewest holders. A way whose live speculative bits
belong to the requester's own transaction is never chosen. Holder counts
saturate at four, and a coarse entry counts as four.

The victim's entry moves to the eviction buffer in D3 with all holders as
targets, except a speculative writer whose epoch died in an abort. A row write
resolves the stale bits of every way of the row, not only of the way that the
lookup decides, with the live-map snapshot that D1 took.

A lookup is replayed, with no change to the arrays, when all ways of its set
are locked, when it needs a victim while the eviction buffer has no free entry
(counting insertions still in flight), when its line entered the eviction
buffer after its allocation, when it is a far atomic whose core's
transaction ended in an abort after the D1 snapshot (section 9.2), or when its
row shows a directory error (section 5.6).

5.4 Evict
---------

An Evict takes no tracker and is never retried. It waits in the Evict queue for
a slot, removes its core from the entry in D3 whether it hits or misses, and is
answered Comp OK from a completion queue in the pipeline. In coarse mode the
group bit stays. An Evict whose lookup is cancelled by a directory error is
not completed. It waits in a re-offer store of the pipeline, which goes ahead
of the Evict queue head, so no Evict is lost. The Evict queue keeps Evicts off the tracker, which the fill
targets need (Bayburt-HN Design Review, row 7).

5.5 Check code
--------------

Each 64-bit way slot of a directory row, the entry with its zero pad bits, has 8
check bits of a Hsiao SECDED code, computed by ``bhn_secded``. Data column j of
the parity-check matrix is the j-th byte of odd weight 3 or more, taken by
weight and then by value, and check bit i has the unit column e_i. A 64-bit
slot uses the 56 columns of weight 3 and the first 8 of weight 5, so each check
bit covers 21 to 28 data bits. A constant function builds the columns, and the
module takes slots of up to 120 bits, which covers the 73-bit slot of the proof
build's format 0. A nonzero syndrome that equals a column names the bit to
correct. Any other nonzero syndrome, including every syndrome of even weight, is
an uncorrectable error. The all-zero slot has all-zero check bits.

Each directory bank has a check array beside its entry array, driven with the
same enable, write enable and address, so both rows are read and written in the
same cycle. The check bits of way w are bits [8w+7:8w] of the check row.

5.6 Checking and correction
---------------------------

D1 forms the syndrome of every way from the row that the entry array returned
and its check row, beside the tag compare, and registers the syndromes into D2
together with their OR. In D2 a lookup is cancelled when it is valid, some way
has a nonzero syndrome, and its row did not come from the corrected-row store
(section 5.7). D2 also corrects every way by flipping the bit that its
registered syndrome names, and replaces a way with an uncorrectable error by the
poisoned slot, which is zero except for state 3 (section 5.8). The corrected
row goes to the D3 row register.

A cancelled lookup does no work of its own. D3 writes the corrected row with
fresh check bits, resolves no stale bits, has no target way, touches no
pseudo-LRU state, inserts nothing into the eviction buffer, sends no abort and
leaves the speculative set map unchanged. The source is told, and offers the
lookup again, as listed below.

============== ===================================================================
Source         After a cancel
============== ===================================================================
Request        D3 returns a replay. The tracker drops the early data and offers
               the request again (section 4.4).
Evict          Not completed. It waits in the re-offer store (section 5.4).
Flush          ``fl_done_retry`` is set, and the flush sequencer looks up again
               16 cycles later.
Scrub visit    ``scr_done_valid`` with ``scr_done_cancel``. The scrubber offers
               the same set again (section 9.3).
Patrol visit   ``pat_done_valid`` with ``pat_done_cancel``. The patrol sequencer
               offers the same set again (section 5.9).
============== ===================================================================

Every D3 row write other than initialization writes the check bits that the
encoder forms from each written slot. A row with an error thus costs one more
lookup slot, and the second lookup finds the row correct unless a cell is stuck.

D3 reports each lookup with an error once, with the number of ways corrected
and the number with an uncorrectable error, the lowest of each with the
syndrome of the corrected one, and whether it is a hard error. The registers
count, record and log these events as the Bayburt-HN Interface Specification,
section 14.6, gives.

5.7 Corrected-row store
-----------------------

``bhn_dir_ecc`` holds a corrected-row store of two entries, each with a valid
and a watch bit, a set and a row. The corrected write of a cancel fills a free
entry, entry 0 first, and sets its valid and watch bits. When both entries are
valid, the corrected row goes to the array only. The fill choice and the load
of the row registers depend on D3 alone, never on the source that D0 chooses.

D0 compares the set of each source with both entries beside the source choice,
and the chosen source selects the match. On a match, D1 takes the row from the
store instead of the array, with the bank select off and the store row ORed
into the decision row. A row from the store is never cancelled, so the second
attempt of a cancelled lookup completes even when a cell of its row is stuck.
A lookup of the set that completes frees the entry. An entry is kept only for
that one lookup, because a row served from the store hides every later error
of the array row from the lookups, the patrol included. Every D3 write of a set
held in the store also updates that entry's row, so the store never holds an
older row than the array. A write that carries an injected flip invalidates the
entry of its set instead, so that the flip reaches later lookups. An entry is
never replaced between the D0 match of a lookup and its D1 read, because the
entry that D0 matches is valid and a fill takes only a free one, and the set
interlock keeps any other write of that set out of those cycles. The same
interlock makes the lookup that reads a held entry the only one of its set in
D1 to D3, so the row update and the cancel of a held set act only if the
interlock fails. They are kept as a guard.

A held entry waits for the next lookup of its set, which comes because every
cancelled source offers its lookup again. Two entries let two corrections that
are outstanding at once, such as those of a request and a patrol visit, both
complete on the second attempt. A third corrected row while both are held
goes to the array only. If its cell is stuck, its next lookup is cancelled
again, and it takes an entry once one of the held sets has completed, so no
set waits without bound. With more than two stuck rows looked up at once, a
lookup can therefore take more than two attempts.

A lookup that reads its row from the store while the array's syndrome is
nonzero reports a hard error, because the cell did not take the corrected
value. Since the entry is freed by that lookup, a stuck cell is corrected and
reported again at each later lookup of its set, which then takes two attempts.

5.8 Poisoned ways
-----------------

A poisoned way (state 3) never hits, counts as locked in ``bhn_dir_ways`` so the
victim search skips it and never chooses it, and is not valid for holder
counting. ``bhn_dir_ways`` exports the vector of poisoned ways to
``bhn_dir_decide``, which answers a request that misses in such a set as the
Bayburt-HN Interface Specification, section 14.6, gives. The lookup then writes
no entry, chooses no victim and sends no snoop. A WriteBack or WriteClean that
misses there reserves a write-back line and is answered CompDBID, so its data
reaches memory, and an Evict that misses there completes as usual. The early
memory read of a request answered with an error is dropped as for any failed
request.

``bhn_dir_resolve`` and ``bhn_sharer_enc`` leave a poisoned slot unchanged, so
a row write keeps it. A flush of a poisoned way writes I, completes at once,
inserts nothing into the eviction buffer and is not counted in CNT_EVICTIONS.

5.9 Patrol
----------

``bhn_patrol`` in the maintenance unit visits the sets 0, 1, 2 and onward in
turn, one visit per effective period, which is PATROL or 64 cycles, whichever
is longer. A visit is offered when a period has passed since the last visit was
taken, and it becomes urgent when it has waited a further full period. One
visit is in flight at a time. After the pipeline takes a visit, the sequencer
waits for its done from D3, offers the same set again after a cancel, and
moves to the next set otherwise. Patrol makes no offer during initialization
or while PATROL is zero. A patrol visit enters D2 as a maintenance lookup, and
the pipeline forces it to write, touch, insert and abort nothing unless it is
cancelled, so a visit changes the row only by correcting it.

The urgent lookups take slots from the Evict queue and the tracker. An urgent
scrub visit takes at most one slot in 16 cycles, and an urgent patrol visit at
most one in 64, so together they take 5 slots in 64, below one slot in ten,
whatever PATROL holds (Bayburt-HN Design Review, row 47). Flushes are started
by software one at a time and are not part of this share.

5.10 Error injection
--------------------

The fields of ECC_INJECT reach the pipeline as ``inj_armed``, ``inj_bit0``,
``inj_bit1``, ``inj_double``, ``inj_way`` and ``inj_target``. While the
injection is armed, the next D3 row write other than initialization forms its
check bits and then flips the chosen bits of the codeword of way W, so the
array holds a codeword with a single or double error. W is the target way of
the write when ``inj_target`` is set and the write has one, and ``inj_way``
otherwise. ``inj_done`` pulses in that cycle, and the register disarms and sets
done. The flip mask is decoded from the register fields alone, so it adds one
XOR to the write data.

6 Directory entry
=================

6.1 Format 0
------------

Format 0 serves the large build. It names up to three holders by 6-bit pointer,
and on the fourth distinct holder it switches to a 16-bit coarse vector in the
low bits of the pointer field. Coarse group g covers cores g*G to g*G+G-1, with
G = max(1, NUM_CORES/16). In E the owner is pointer 0. The fields of the large
build are listed below, from bit 0 upward.

================= ========= ======================================================
Field             Bits      Meaning
================= ========= ======================================================
state             [1:0]     I, S, E or POISON (0 to 3)
tag               [29:2]    address bits [47:20]
coarse            [30]      the sharer field holds the coarse vector
sharers           [48:31]   pointer i in [6i+5:6i], or the coarse vector in [15:0]
ptr_valid         [51:49]   one per pointer
spec_rd           [54:52]   speculative reader, one per pointer
epoch             [60:55]   epoch of pointer i in [2i+1:2i]
spec_wr           [61]      pointer 0 wrote the line speculatively
overflow          [62]      all holders count as speculative readers
================= ========= ======================================================

6.2 Format 1
------------

Format 1 serves the small build. It names each holder in an exact vector and
records speculative readers in two speculative pointers. In E the owner is the
single vector bit, and a speculative writer also takes speculative pointer 0.
The fields of the small build are listed below, from bit 0 upward.

================= ========= ======================================================
Field             Bits      Meaning
================= ========= ======================================================
state             [1:0]     I, S, E or POISON (0 to 3)
tag               [30:2]    address bits [47:19]
vector            [46:31]   one bit per core
spec pointer 0    [53:47]   core [50:47], valid [51], epoch [53:52]
spec pointer 1    [60:54]   core [57:54], valid [58], epoch [60:59]
spec_wr           [61]      the owner wrote the line speculatively
overflow          [62]      all holders count as speculative readers
================= ========= ======================================================

The entry is 63 bits wide in both shipped builds, and each way occupies a
64-bit slot of the row whose unused bit is zero. The check bits of each slot
are kept in the check array of the bank (section 5.5). Elaboration fails when the
directory maps onto macros and the entry is wider than 64 bits. The proof
build keeps its directory in flops and may be wider. With format 0 it keeps
6-bit pointer fields, of which a core number uses the low two bits, and a
38-bit tag, for 73 bits. With format 1 it has a 4-bit vector and 5-bit
speculative pointers, for 56 bits.

6.3 Sharer encoding
-------------------

``bhn_sharer_dec`` turns an entry into a holder vector, a speculative reader
vector and a speculative writer, and looks each speculative bit up in the live
map. ``bhn_sharer_enc`` builds the next entry from the decision, which is to
make an owner, add a holder, remove a holder or clear the entry. It resolves
stale bits and sets overflow as the Bayburt-HN Interface Specification,
sections 9.3 and 9.4, give. A request never clears the live speculative bits of
its own requester.

The live map has one bit per core and epoch value, indexed by core*4+epoch, so
it is 256 bits wide in the large build and 64 bits in the small build. A pointer
is looked up with one 256-to-1 selection of eight multiplexer levels, which D1
performs for all pointers of all ways in parallel. The abort engine also
exports a map of the epochs that ended in an abort, with the same indexing, to
resolve stale speculative writers.

7 Snoop unit and eviction buffer
================================

The snoop unit turns a snoop command from the tracker into one SNP flit with
the target vector, the home tag, the requester's node and tag, and the address.
Each tracker and each eviction entry has a vector of the targets that still owe
a response, loaded from the target vector at launch. A response clears the bit
of its node. It counts only when that bit was set, and a response from a core
that was not snooped, or a second one from the same core, is dropped with its
fwd and dirty bits and logged UNEXP_RSP on channel RSP (Bayburt-HN Interface
Specification, section 14.2). The bit is cleared without waiting for that
check, because clearing a bit that is already clear changes nothing, and the
node is decoded to one bit per core before the response register. A response
with dirty set also waits for its data to reach the write-back buffer. When no
target owes a response and any dirty data is in, the snoop unit reports done to
the tracker, with whether any responder forwarded and whether dirty data came. Finished snoops are reported round robin, with one pointer for
the trackers and one for the eviction entries, so none waits behind a stream of
others.

The eviction buffer takes one insertion per cycle from D3 and never refuses
one, because the pipeline keeps its own count of free entries less the
insertions in flight. If the victim was E, a write-back line is reserved and
home tag 128+n, where n is the entry number, is steered to it before the SnpInv
leaves. The entry ends when all responses and any dirty data are in, and an
unused write-back line is then released. The line of each entry is exported to
the hazard CAM of the tracker, and the end of an entry wakes its waiter. An
entry with no targets ends at once.

8 Data path
===========

8.1 Line buffer
---------------

The line buffer holds one 64-byte slot for each tracker, as two 256-bit rows
(row slot*2+beat) in one ``bhn_ram_1r1w``. AXI read data is written into the
slot of its ARID, which is the only writer. Outbound CompData and the line
operations of section 8.4 share the read port one line at a time and take turns
when both wait. A small output queue absorbs the read latency, so egress sees
the two beats of each CompData back to back.

8.2 Steering
------------

Data bound for memory from a core (WriteBack, WriteClean, a dirty forward or a
back-invalidation) goes from DAT straight into a write-back line that was
reserved before the CompDBID or the snoop left. A steering table, indexed by
tag, holds the write-back line for each tag that waits for data, and the
tracker and the snoop unit write it through one port each. After beat 1 of a
steered line, the transfer unit reports done to the tracker and the snoop unit,
and commits the write-back line to the memory port. Inbound DAT with a tag that
is not steered is dropped and logged. Steering keeps write-back data out of the
line buffer, whose ports would otherwise carry each byte twice (Bayburt-HN
Design Review, row 11).

A far atomic steers its tag as an operand instead. Bytes 0 to 15 of WriteData
beat 0 are written into the row of that tag in the operand array, which has
TRACKERS rows of 128 bits. Beat 1 is dropped, and nothing is committed. A
release of a write-back line never clears an operand entry.

The steering port of the tracker serves write-back reservations first. An
operand steer that loses a cycle to a reservation takes the port in the next
cycle, and the reservation waits for that cycle, so an operand steer waits at
most one cycle.

8.3 Memory port
---------------

Reads come from the tracker and wait in a pending table, not a FIFO, while a
write-back line or the write ordering table holds their line, so a blocked read
never holds up reads of other lines. The write-back buffer has WBB_LINES lines,
a free list and two reservation ports, one for the tracker and one for the
eviction buffer. A committed line is written with its index as AWID and frees
when its last W beat is accepted. Its address then stays in the write ordering
table until the B response. A write waits while an older write of its line is
in the table, and a committed line waits for the lines of its address that were
committed before it, so the writes of one line reach memory in commit order
(Bayburt-HN Interface Specification, section 12). A full write ordering table
holds AW. All AXI outputs come from registers, except that ARADDR and ARID pass
one two-way select whose select is itself a register.

8.4 Line operations
-------------------

A far atomic, a DMA write and a DMA read end in a line operation of
``bhn_xfer_lineop``. The tracker asks for it once the memory read of the entry,
if any, is in its line-buffer slot and, for a write, a write-back line is
reserved. The engine takes one operation at a time, each about seven cycles
long, with one more for an atomic. It reads both rows of the slot in
consecutive cycles, the row with an atomic's word first. ``bhn_atomic_alu``
registers the selected old word and the operand row (X). In the next cycle (Y)
it adds each 16-bit piece twice, without and with a carry in, and registers
both sums and their carries out. A logical operation registers its result in
place of both sums. In the cycle after (Z) the carry into each piece is formed
from the registered carries in at most two AND-OR steps and picks one of the two
sums. In Z the engine writes the new word into the row that Y registered as
read, while the second row goes to the other beat register. No cycle holds more
than the word select behind the line-buffer read, or more than a 16-bit add,
whatever adder synthesis chooses. The work of each operation is listed below.

============== ====================================================================
Operation      Work
============== ====================================================================
Far atomic     Reads the operand row, computes the new word in ``bhn_atomic_alu``,
               sends CompData with the old value in the cycle after the word is
               read, and writes the line with the new word to the write-back line.
DMA write      Merges the entry's write data by its strobes into the line and
               writes it to the write-back line.
DMA read       Delivers both rows to the DMA port's entry.
============== ====================================================================

An atomic starts only when the output queue has room for both CompData beats.
Inbound DAT has the write-back line port and the commit port first, so the two
result rows are written, and the line is then committed, in cycles that
inbound DAT leaves free. A cycle in which a result row or the commit waits
because inbound DAT holds its port is a lost cycle. Once an operation has lost
LOST_LIMIT = 4 cycles, the engine holds inbound DAT in the ingress receive
buffer by taking ``dat_in_ready`` low for one cycle ahead of each row write and
of a commit that still needs a port, at most twice per operation. The bound
that this gives is derived in section 11.7.

The engine reports done to the tracker only after the commit, and the tracker
keeps the line busy until then, so a later request of the line reads memory
behind the new data. A failed memory read makes an atomic answer CompData
status ERR and a DMA access answer SLVERR, and nothing is written.

8.5 DMA port
------------

The DMA port keeps DMA_ENTRIES entries in flops. An entry holds one AXI
transaction from its address handshake to its last response, with its ID,
address, length, size and response, a 64-byte line buffer with 64 byte strobes,
and done and error flags. Every accepted transaction takes an entry, and only
good transactions other than exclusive writes are offered to the tracker. Each
address is taken into a holding register, and ``bhn_dma_check`` checks it there
in the next cycle, DECERR before SLVERR, while its entry is written. The entry
counts as taken from the handshake.

AWREADY and ARREADY are registered. Each is high when an entry will be free in
the next cycle, and with one entry left the two channels take turns. A write
takes the lowest free entry and a read the highest, so both channels can be
taken in one cycle. A first-in first-out queue of entry indices names the write
that owns the W channel, and WREADY is high exactly while that queue is not
empty. Each beat uses the half of the line that the Bayburt-HN Interface
Specification, section 13.1, gives.

Requests reach the tracker in the order in which transactions become ready,
through a queue that can take a read at its address handshake and a write at
its last W beat in the same cycle. The line-operation engine reads the line
and strobes of a write combinationally and writes the two halves of a read into
the entry. ``bhn_dma_resp`` keeps, for each entry, the older entries of the
same ID and direction not yet answered, and picks round robin among finished
entries that have none, separately for B and R, which gives the response order
of the Bayburt-HN Interface Specification, section 13.2. The beats of a read
leave together. B leaves through one output register and R through two, so
RREADY never reaches the wide data registers. The line offset of the R beat
being formed is a register, set to Aligned(AxADDR) when the read is picked and
stepped by 2^size with each beat, so the data select waits for no add. An AW
error and an AR error in one cycle log the write on error port 5 and set
err_lost for the read.

9 Transactions
==============

9.1 Abort engine
----------------

The abort engine holds the transaction table of the Bayburt-HN Interface
Specification, section 9.1, as one record per core in flops. A record keeps its
state, start timestamp and epoch, whether an AbortAck is owed, one immediate
and one deferred answer, and for each of the four epoch values whether it ended
in an abort and whether its stale bits may still be in the directory. The
engine exports three vectors from registers, which are the live map (core c is
ACTIVE in epoch e), the dead map (epoch e of core c ended in an abort and is
not current) and the start timestamps. TxBegin, Commit and core Abort arrive
from ingress at one per cycle, and answers leave through a round-robin choice
into one output register. Answers to TxBegin, Commit and Abort carry no
address, so a record keeps only the request tag.

A Commit sets the record to COMMITTING as soon as it arrives. A Commit that
reaches the table in cycle t is seen by live-map reads from cycle t+1, and its
window is every lookup in D1, D2 or D3 in cycle t. The Commit is answered no
earlier than cycle t+3, when each lookup of the window has left D3. An abort
request from one of those lookups wins, and the Commit is answered FAIL
(Bayburt-HN Design Review, row 1).

Abort requests come from D3 with a core vector, the epoch in which the lookup
saw each core live, one cause, and the subset of cores that conflict only
through overflow or coarse membership. A request whose epoch is no longer
current is ignored, so a core is aborted once per epoch however many lookups
decide it. Pending Aborts are kept as one core vector for each (cause, epoch)
pair, which gives 16 pairs for the four causes that the slice raises. In each
cycle a round-robin choice among the non-empty pairs sends all cores of one
pair in a single multicast flit, so a pending core leaves within 16 flits. The
choice is made a cycle ahead from the next core vectors and the next pointer,
and it is held in a register. Any other cause, which the pipeline never raises,
still aborts its cores as CONFLICT, because their records have already left the
epoch, and the checker of the engine flags it. An AbortAck counts as owed from
the cycle after egress took the Abort. AbortAck is registered inside the
engine, so it acts one cycle after ingress presents it.

9.2 Conflict arbiter
--------------------

The conflict arbiter sits in D1 and D2. The older-than vector of the requester
has one bit per core and is formed from a 32-bit signed difference of start
timestamps, with the core number as tie-break. It is computed in D0 and D1 from
registered timestamps, so only the final AND and OR with the conflict set fall
in D2. D1 takes one snapshot of the live and dead maps for each lookup, and all
decisions of that lookup use it.

An abort request leaves D3 one cycle after its decision, and the maps of the
engine show it one cycle later, so the two lookups behind the deciding one
still see the aborted core live in their snapshots. For every request but a far
atomic this is harmless, because the engine ignores a second abort of an epoch
and speculative bits written for the dead epoch are stale at once. An atomic,
however, would be answered Comp FAIL while its core receives an Abort of
another cause, which the Bayburt-HN Interface Specification, section 10, rules
out.

D2 therefore checks whether the snapshot epoch of the requester has since ended
in an abort, from the dead map that it receives in D2 and from the abort
request that D3 holds in the same cycle. An atomic that would fail on an ended
epoch is replayed with no abort request, and its next lookup finds the core not
live and performs it. The check reads only registers and ends at the D3 result
and abort-request registers, so the D2 decision path is unchanged. A core Abort
taken while the atomic is in D2 or D3 is not seen, and the atomic is then
answered Comp FAIL with no ATOMIC Abort, which the specification allows. The
pipeline checker asserts that an ATOMIC request never names a core that one of
the two requests before it named, and the top-level checker asserts that it
never follows a slice abort of its core by one or two cycles.

9.3 Scrubber
------------

The speculative set map in ``bhn_spec_set_map`` holds one bit per set. D3 sets
a bit when it writes a speculative bit into the set, and a scrub visit clears
it when none is left. A mark or clear waits one cycle in a pending register
before it is written into the map, and the map output applies the pending one,
so every reader sees it in the cycle after D3 as before while the late D3
decision loads a few registers rather than every bit of the map. The pending
set is held as two one-hot halves of its number, so each map bit reads one bit
of each half and no decoder of the whole set number lies between the pending
registers and the readers of the map. A scrub visit reads its set and rewrites every way with
its stale bits resolved. The scrubber finds the next marked set from a summary
bit per group of 32 sets and then takes the marked sets of a group word one per
cycle, so unmarked sets cost no slot. The offered set sits in a candidate
register with a spare register behind it, so the word and group search advance
on registers alone and the slot decision only moves sets between the two.
Visits take lookup slots as section 5.2 describes.

A visit stays the candidate until it leaves D3 without a cancel, and a
cancelled visit is offered again before the scrubber moves on, with one visit
in flight at a time. A pass therefore ends only when every visit of its sweep
has completed its D3 write without a cancel, and the scrubber then toggles the
pass parity (Bayburt-HN Design Review, row 44). One visit in flight still
meets a period of 16 cycles or more, because a visit leaves D3 four cycles
after it is taken. An epoch that
ends in cycle T is charged to the pass in progress at T+4, because a lookup that
saw it live writes its bits by T+3. It is clean at the end of the following
pass. Between two passes the gap between visits can reach 13 cycles, which is
why a period below 16 counts as 16.

A visit is urgent once the gap since the last taken visit reaches the period
less four cycles. The period is SCRUB_PERIOD, or 64 when it is zero, and at
most 16 while any TxBegin is held. The urgency of the next cycle is registered
twice, once for each value of the hold flag, and the hold flag selects one. The
hold flag is a register of the abort engine, loaded with the OR of the next
hold states of the records, so ``scr_urgent`` leaves the scrubber one
multiplexer after registers. The urgency registers compare against the next
value of SCRUB_PERIOD, so a write to it applies from the cycle the register
holds it.

10 Arrays
=========

Every array sits behind a RAM wrapper, which maps an array of more than 4,096
bits onto ASAP7 macros and a smaller one onto flops. The single-port wrapper
uses ``fakeram7_256x256`` tiles, and ``fakeram7_256x32`` tiles for the
directory check bits. The one-read one-write wrapper uses
``fakeregfile_32x46`` tiles up to 32 rows, ``fakeregfile_64x64`` up to 64 rows
and ``fakeregfile_128x64`` beyond. A directory write replaces the whole row that
its lookup read, so no write mask is needed. Each bank is a separate wrapper, so
D0 can read one bank while D3 writes another. The arrays of the two shipped
builds are listed below, with the macro areas of the library views. The areas of
the check-bit macros are computed from the outline in the platform's LEF of
``fakeram7_256x32``, 8.36 um by 42.0 um, which is 351.12 um2 per macro.

========================= ================ ====================== ========================= ============
Array                     Build            Organization           Macros                    Area (um2)
========================= ================ ====================== ========================= ============
Directory                 large            8 banks x 256 x 1024   32 x fakeram7_256x256     88,060
Directory check bits      large            8 banks x 256 x 128    32 x fakeram7_256x32      11,236
Pseudo-LRU                large            512 x 64, 4 sets/row   4 x fakeregfile_128x64     1,101
Line buffer               large            128 x 256              4 x fakeregfile_128x64     1,101
Write-back buffer         large            32 x 256               6 x fakeregfile_32x46        494
Request queue             large            64 x 128 (69 used)     2 x fakeregfile_64x64          459
Operand array             large            64 x 128               2 x fakeregfile_64x64          459
Directory                 small            4 banks x 256 x 512    8 x fakeram7_256x256      22,015
Directory check bits      small            4 banks x 256 x 64     8 x fakeram7_256x32        2,809
Pseudo-LRU                small            128 x 64, 8 sets/row   1 x fakeregfile_128x64       275
Line buffer               small            48 x 256               4 x fakeregfile_64x64        917
Write-back buffer         small            16 x 256               flops                          \-
Request queue             small            8 x 67                 flops                          \-
Operand array             small            24 x 128               flops                          \-
========================= ================ ====================== ========================= ============

The total macro area is 102,910 um2 in the large build and 26,016 um2 in the
small build. The proof build keeps its 32 check bits in flops. The pseudo-LRU
array has no check code, because a flipped bit there only changes the choice of
a victim among the unlocked ways. Tracker state, the hazard CAM, the ack table,
the eviction buffer and the transaction table are flops, because they are
searched in parallel. The
entries of the DMA port, four lines with their strobes, are flops as well,
because the line-operation engine reads them combinationally.

11 Budgets
==========

11.1 Timing
-----------

Each stage must close at 1.875 ns at the slow corner. The macros have a clock
to output delay of 0.218 ns and an input setup time of 0.050 ns in their timing
views. D1 therefore has about 1.6 ns after the array output for the tag compare,
the syndromes, the live-map selections and the holder counts, which run side by
side. D0 has
1.825 ns from its registered inputs to the macro address pins.

The live-map lookups, the fewest-holders minimum and the pseudo-LRU walk would
not fit in series in one stage, so D1 registers the per-way masks and the
result of comparing the holder counts of every pair of ways, and D2 only masks
and selects (Bayburt-HN Design Review, row 10). D1 also decodes the core of the
requester into a one-hot vector. D2 picks the lowest free or dead way of the
victim choice by prefix ORs. The fields that the leaving way takes along (tag,
state, holders and abort vectors) are chosen for the pseudo-LRU walk by a tree
of selects that follows the walk, each node steered by its own direction, and
for a free, dead or flushed way by an AND-OR beside it, so the last step of
the walk meets one select. The hit entry, its holders, owner, state flags and
overflow holders are selected at the end of D1 and registered, together with
whether the requester, another core or any core holds the line, the poisoned
ways, and whether each hit way is owned by the requester. D2 therefore starts
the decision from these registers and selects only the live readers and the
writer of the hit way itself, because the live-map lookups that they need end
late in D1. The scrub or patrol flag and the flush flag that the decision reads
are registered copies kept apart from those of the stage, and the victim
record select has its own flush copy. The hit entry register feeds D3, and
whether a dropped writer or a miss leaves the entry empty is registered as one
bit taken from the state of the chosen entry and applied in D3. D2 also
registers the abort and snoop flags of the decision beside the vectors that
they select (the victim's aborts, the conflict set, the holders and the
requester), and D3 forms the abort cores, the false
aborts and the snoop targets with one AND-OR, so no late decision flag loads a
vector of core bits. The search of D0 for sets held in D1 to D3 and for the
bank that D3 writes reads copies of the stage sets kept for it alone. The read
bank select of D1 has one copy for each way, so the row select needs no wide
buffer tree before the tag compares and holder counts. The buffer
trees of the address registers, which load the tag compares, the array
addresses and the lookups of other units, therefore do not come before the
source choice and the array enables.

The source choice of D0 starts from registers. The Evict queue and the
re-offer queue keep their head entry in a register, and the interlock compares
the re-offered Evict and the queue head side by side, so the re-offer valid
selects only the result. Each source's bank select, array read select, array
row and corrected-row store match are formed beside the arbitration, and the
one-hot choice selects them. The urgency of a scrub visit arrives late from the
scrubber, so an urgent visit overrides the choice last. The load of the
corrected-row store depends on D3 alone (section 5.7).

The tracker keeps its late signals, which are the grants of its arbiters, the
ready of the pipeline and the allocation decision, off wide logic. Each grant
or completion reaches only the state bits of its own state and of the states it
may enter (section 4.4). The issue offer, its set and its valid flag are
registers, so neither a set compare nor the state of an entry follows the age
matrix. The allocation fields are selected by registers (section 4.1), a
register tells whether a tracker is free, the age matrix takes the free entry
before the allocation decision, and an idle entry keeps its flags clear, so the
decision reaches only three state bits, the tail flag and the read request of
each entry. The reservation count of each core reads only the flags of that
core. The dispatch register of ingress carries the source of the request as one
bit per core beside its number, decoded before the register, so admission reads
the reservation of the source without a decode or a selection by core number.
The request queue forms the stepped values of its count from the register
alone, and the push, decided behind the dispatch decode, only selects one. The
ack-table entry of a retired tracker is looked up once for all its waiters.

The other units keep their late paths short by the measures listed below.

================= ==============================================================
Unit              Measure
================= ==============================================================
Memory port       The free-line picks of the write-back buffer and the write
                  ordering table are one-hot prefix ORs. Every free entry of the
                  write ordering table takes the older set of the offered write,
                  so that load follows its own valid bit. The offered line goes
                  to one stage register and reaches the entry a cycle later,
                  and the entry's line is read through the stage until then.
                  The B ID is compared with the next ID of every entry as the
                  response is taken, the offered write by its one-hot grant,
                  so the retirement starts from a match flag per entry. The line of
                  a pending read is compared with a new reservation as both are
                  written. A free AR register takes the next address in every
                  cycle beside a copy of the previous one, and the bypass
                  decision only sets the select between them. Two W output
                  registers take turns, so WREADY enables no data bit. The full
                  flag of the write ordering table is a register, and so is the
                  ready flag of each committed write-back line, formed from its
                  next wait sets.
Abort engine      Each transaction record keeps in a register whether it offers
                  an answer, so the round-robin answer choice starts from
                  registers, and a take needs only the grant and the room of
                  the output register. That room is formed from a kept copy of
                  the output valid flag for every 16 records, so the ready of
                  egress drives few loads. The choice among pending Abort pairs
                  is a register, so the clear of the sent pair waits only on
                  the room of the Abort output register. The records take the
                  one-hot source of ingress, and the core Abort is one AND-OR
                  of it with the active and answer flags of the records. The
                  next choice is found for each outcome of the core Abort and
                  the flit load, from per-core terms of the matching records to
                  which the request valid and the cause are applied last. Each
                  pair wins when it is busy and no pair that outranks it is,
                  with the ranks formed from the pointer alone.
Scrubber          The lowest marked group is found in two levels, blocks of
                  eight groups and then the blocks, so the word select waits on
                  one short priority. Whether the group word holds any set, or
                  exactly one, is a register formed with the next word, so the
                  word, group mask and pass end load under register decisions.
                  A word load that finds no group clears the group mask, which
                  is unused until the pass ends, so the found flag does not
                  enable the mask.
FIFOs             Every FIFO decodes its next full and empty flags from its
                  count, so the AW issue and the push and pop of a FIFO only
                  select them. The Evict queue and the re-offer queue keep a
                  head register that follows the entry at the read pointer.
Snoop unit        A launch is known to have a target before its target vector
                  is selected. The eviction buffer registers its next snoop
                  (entry, line, targets, holder count and write-back flag)
                  from the next state of its entries. The entry that takes an
                  insertion is kept out of that choice, and whether the new
                  victim snoops only selects between the lowest other entry
                  and the new fields. Each entry of the owed table starts its
                  load from a one-hot register of the waiting command, its own
                  eviction entry compare and a copy of the turn flag. The take
                  of a response is registered one-hot per entry, and the node
                  and address of every response are registered beside a copy
                  of the valid bit, so the error decision loads only the error
                  valid bit, which selects them over the fields held from the
                  previous error.
DMA port          The line offset of the read beat being sent is a register,
                  stepped with each beat, so the read data select waits for no
                  add. The error log keeps a copy of each held address, and
                  the address check only selects a copy in the next cycle.
Transfer unit     Whether a new send finds its first beat on the early
                  line-buffer read is decided as the send and the read are
                  taken, and registered, so the read port select and the send
                  done wait on no ID compare. The atomic ALU registers each
                  piece sum with and without a carry in (section 8.4), so the
                  carries only select finished pieces before the beat
                  registers.
Registers         A statistics counter adds only in its low 16 bits. Their carry
                  selects a register that holds the high half plus one, and the
                  wrap is read from the high bits and the carry of the low bits,
                  so no 32-bit add sits in the cycle of a counter.
================= ==============================================================

The directory ECC adds the paths below. The plan for each is given here, and
their slack is left to the synthesis timing run. The check macros have the same
clock to output delay and setup time as the entry macros.

========================= ==================================================================
Path                      Plan
========================= ==================================================================
D1 syndrome               Runs from the array outputs beside the tag compare. Each syndrome
                          bit is the XOR of at most 28 data bits and one stored check bit,
                          five levels of two-input XOR. The syndromes and their OR are
                          registered into D2, so no decode follows in D1. The store row
                          adds one OR input to the bank select of the decision row.
D2 cancel                 The AND of three registers (lookup valid, syndrome OR, row from
                          the store). It is used late, as the last select at the inputs of
                          the D3 registers that carry the write, result, pseudo-LRU touch,
                          insertion and abort, so it never passes through the decision.
D2 correction toward D3   From the registered syndromes, an 8-bit compare with each
                          column, the XOR into the row and the select of the poisoned slot,
                          into the D3 row register. It runs beside the decision.
D3 encoder                D2 encodes every form the new entry can take, ten cases of
                          operation and speculation flags, each from the hit way and from
                          an empty entry, and registers their check bits. D3 selects one
                          by the registered operation, flags and empty-entry bit, so the
                          late decision reaches the check arrays through a select only.
                          Each resolved slot has its own encoder in D3. The target way
                          selects finished check bits for each slot, and the injection
                          flip is applied last. The injection mask comes from registers.
========================= ==================================================================

The synthesis timing run of the full-size design (``make synth``) checks these
budgets. Synthesis trades spare time for area, so most paths end close to the
period that it builds for, and the worst slack moves by up to some 100 ps after
small unrelated edits. The netlist is therefore built for 92 % of the period,
and the verdict times the full period with ideal clocks and wires estimated
from the die area. A path that still comes close is fixed in RTL rather than
left to the next run.

11.2 Fill rate
--------------

The fill targets and the conditions under which they hold are given in the
Bayburt-HN Interface Specification, section 16. The latencies of each step that
the design must meet to reach them are listed below.

====================================================== =========
Step                                                   Cycles
====================================================== =========
REQ flit at the slice to tracker allocation            2
Allocation to ARVALID                                  2
AR handshake to first R beat (memory)                  120
Second R beat                                          1
Last R beat to last DAT beat on ``m_dat``              4
Last DAT beat to tracker free                          1
====================================================== =========

A clean read miss thus holds its tracker for 128 cycles and is answered 129
cycles after its REQ flit arrives.

With two reads outstanding per core, as those conditions give, no read is
retried and the request queue is never empty. A freed tracker takes the queue
head within one cycle, so each tracker serves one fill per 129 cycles or less.
That bounds the large build at 64/129 = 0.496 and the small build at 24/129 =
0.186 fills per cycle. In the large build two lookups per fill (the read and its
Evict) and one scrubber slot in 64 cycles set a lower bound of
(1 - 1/64)/2 = 0.492 fills per cycle. With patrol at its shortest period of 64
cycles one more slot in 64 goes, and the bound is (1 - 2/64)/2 = 0.484 fills per
cycle, still above the target of 0.45 (Bayburt-HN Design Review, row 47). The
small build has 0.016 fills per cycle of margin, about 11 cycles of tracker time
per fill, and its lookups are not the limit.

With one read per core the large build completes one fill per round trip of
138 cycles (the 129 above, two mesh crossings of 4 cycles and one cycle in the
core), which gives 64/138 = 0.46 fills per cycle. With four reads per core the first
sends exceed the 128 places and are retried. Grants are decided as places free
(section 4.1), so the retried reads are served without REQ carrying a resend
for every fill, and the trackers again bound the large build at 64/129 fills
per cycle.

11.3 Pipeline and channel load
------------------------------

The loads at the fill targets are listed below. Each fill brings one read and
one Evict, and the scrubber takes at least one slot in 64 cycles.

================================= ========================= =========================
Resource                          Large (0.45 fills/cycle)  Small (0.17 fills/cycle)
================================= ========================= =========================
Lookups per cycle, of 1           0.92                      0.36
REQ flits per cycle, of 1         0.90                      0.34
RSP flits out per cycle, of 1     0.45 (Comp of Evict)      0.17
RSP flits in per cycle, of 1      0.45 (CompAck)            0.17
DAT beats out per cycle, of 1     0.90                      0.34
AXI R beats per cycle, of 1       0.90                      0.34
Line buffer write, read port      0.90, 0.90                0.34, 0.34
Ack table entries in use          5 of 16                   2 of 8
================================= ========================= =========================

The lookup load leaves 8 percent of slots in the large build, and patrol at its
shortest period takes a further 1.6 percent, so D0 must issue in nearly all
cycles, and bank conflicts must be avoided by choosing another
source. REQ leaves room for about one resent read in every 4.5 fills, so the
large build cannot absorb heavy retry. The request queue therefore takes reads
while trackers are busy (Bayburt-HN Design Review, rows 8 and 19). The ack
table estimate uses a CompAck round trip of 11 cycles.

REQ has 8 receive slots, so at 0.90 flits per cycle the credit loop, from a
flit entering the slice to the mesh port sending the flit that its returned
credit allows, must stay within 8 cycles. Credits are exchanged with the
adjacent mesh port, and the loop is a few cycles when that port uses a credit in
the cycle after it receives it. A credit path that also took the 4-cycle
crossing in each direction would stretch the loop to about 10 cycles and cap REQ
at 0.8 flits per cycle.

11.4 Writes and evictions
-------------------------

A write-back line is held from its reservation to its last W beat, about 16
cycles with 4-cycle crossings, so 16 lines carry 1.0 lines per cycle in the
large build and 8 lines carry 0.5 in the small build. A write ordering entry is
held for about 124 cycles with a 120-cycle write response, so the table limits
sustained writes to 32/124 = 0.26 lines per cycle in the large build and
16/124 = 0.13 in the small build. An eviction entry is held for about 15 cycles,
so the eviction buffer carries 0.53 evictions per cycle in the large build and
0.27 in the small build. No requirement sets these rates. They are listed so that
a write-heavy test can be judged against them.

11.5 Abort latency
------------------

An abort is decided in D2 and sent to the abort engine from D3, three cycles
after D0. The engine advances the epoch and builds the Abort flit in one cycle,
and egress registers it in the next, so the Abort is on SNP in the sixth cycle
after D0, within the limit of the Bayburt-HN Interface Specification, section
9.7.

11.6 Scrubber
-------------

A scrub pass lasts as many scrub slots as there are marked sets. At one slot in
64 cycles and M marked sets a pass takes 64M cycles, and at one slot in 16 while
a TxBegin is held it takes 16M. Because only marked sets are visited, a pass is
short when few sets carry speculative bits, which avoids the 131,072-cycle pass
that a sweep of all 2,048 sets would take (Bayburt-HN Design Review, row 9).

A held TxBegin waits for the end of the pass after the one its epoch was
charged to, so it waits up to two passes and the charge delay. With 2 sets, a
held TxBegin is released after at most 57 cycles in which no Abort of its core
waits to leave, when the pipeline takes an urgent visit by its fourth urgent
cycle and the core answers an Abort at once (section 13.2). The bound grows with
the number of marked sets, and larger builds have no proved figure.

11.7 Line operations behind inbound DAT
---------------------------------------

The results of a line operation are outstanding from the cycle its first row
is ready to be written until its commit. Under unbroken inbound write data this
time is bounded as listed below.

========================================================= =========
Step                                                      Cycles
========================================================= =========
Two row writes and the commit, without inbound DAT        3
Lost cycles before the engine holds inbound DAT           4
First hold to a free write or commit port                 1
A commit that finds its port taken once more after a hold 1
Results outstanding, at most                              9
========================================================= =========

A hold stops inbound DAT for one cycle, so the port is free of it in the next
cycle and the commit port in the cycle after that. Two row writes therefore
need two holds, and a last row or a blocked commit needs one. Inbound DAT
delays the done of a far atomic or a DMA access, and with it the B response of
a DMA write, by at most 6 cycles. The CompData of an atomic leaves before its
results are written, so it is not delayed. Together with the one cycle of
section 8.2 for the operand steer, no far atomic or DMA write waits without
bound for inbound write data.

Inbound DAT loses at most two cycles to each line operation, which lasts at
least 11 cycles when it holds, so the DAT channel keeps at least 9 cycles in 11.
A held flit stays in its receive slot and its credit returns when it leaves,
so the sender sees at most two cycles of credit delay per line operation
(Bayburt-HN Interface Specification, section 5.1). The line-operation checker
asserts the bound of 9 cycles and at most two holds per operation, and the
checker of the send arbiters of the tracker asserts the one cycle of the
operand steer.

12 Checkers
===========

The units carry bound SystemVerilog checkers with concurrent assertions. The
invariants that the checkers of each unit assert are listed below.

====================== ==================================================================
Unit                   Invariants
====================== ==================================================================
Ingress and egress     Receive buffers never overflow, credits are conserved and credit
                       counters stay in range, REQ credits only after initialization, one
                       flit per cycle per channel, Abort ahead of snoops, handshakes held
                       until taken.
Tracker                One active entry per line, a parked entry waits on a live
                       predecessor, grant counts never underflow or overflow, RetryAck
                       only with no unreserved tracker free, D3 results only for entries
                       in the pipeline, locks only past D3, ack-table room, the retire
                       and grant waits of sections 4.1 and 4.5, a grant that can be
                       decided waits for at most four answers and no request is taken
                       meanwhile, an operand steer served in the cycle after it first
                       waits, exactly one answer per request taken and none to a request
                       that is not open, a request held in one place until its answer.
Directory pipeline     No two lookups of one set in D1 to D3, no D0 read of the bank D3
                       writes, no lookup during initialization, a victim is one unlocked
                       way, the eviction buffer is never overfilled, each issued lookup
                       or Evict gives exactly one D3 result three cycles later, one
                       source per slot, a victim never carries the requester's own live
                       bits, abort requests name only cores live in the lookup's
                       snapshot, each flush lookup is answered three cycles later, abort
                       causes only CONFLICT, CAPACITY, ATOMIC and DMA, and an overflow
                       entry names its new single owner whenever that owner is given a
                       speculative-reader bit without a speculative read of its own.
Sharer encoding        Every way of a written row is well formed, ways other than the
                       decided one gain no holder, each encode operation leaves the
                       holder set it names, and a request keeps its own live speculative
                       record unless it aborts its core.
Conflict arbiter       A core's own bits never conflict, losers are conflicting cores, a
                       non-transactional requester never loses, under older-wins a
                       requester loses only to an older core, and the oldest transaction
                       of a contest never loses.
Abort engine           One state per record, an Abort only for the epoch a record just
                       left and at most one per core and epoch, no Commit answered while
                       a lookup of its window can still abort it, answers only to
                       requests taken, AbortAck owed only after the Abort left, slice
                       aborts and Abort flits only with the four causes it encodes, and
                       each record's answer register equal to the answers it holds.
Scrubber               A visit at least every period while a set is marked, at most 16
                       cycles apart while a TxBegin is held, visits only of sets marked
                       in the pass, every set marked at a pass start visited or
                       cleared before the pass ends.
Snoop unit             SNP flits stable and with a target, eviction buffer never
                       overfilled, free and valid counts consistent, responses only for
                       active snoops, a response counted exactly when its core still
                       owes one for that snoop and logged otherwise, a finished snoop
                       reported within as many cycles as its group (trackers or
                       eviction entries) has entries.
Direct transfer        R beats in order with the last beat second, steering tags in range
                       and fresh, beats of one line in order, done only after the data,
                       no write-back write for an operand tag, one done per line
                       operation and only after its commit, DMA read beats before the
                       end of their entry, the output queue never overfilled, line
                       operation results outstanding at most 9 cycles, inbound DAT held
                       only after 4 lost cycles and at most twice per operation, a hold
                       frees the write port in the next cycle and the commit port in the
                       cycle after.
Memory port            AXI payload stable until ready, full write strobes, two W beats
                       per AW with WLAST on the second, one read per ARID, no AR before
                       older writes of its line have their B, no AW while an older write
                       of its line awaits B, no write-back line granted twice, and each
                       line's ready flag equal to its wait sets.
Registers              APB setup and access phases, zero wait states, the error log held
                       until cleared, overflow only with a valid entry, every error event
                       logged or counted as overflow, irq as the AND of status and enable.
Maintenance            A flush busy from its start to its end, one flush at a time, and
                       done only after its eviction entry ended.
DMA port               AXI payload held until taken, no address ready in reset or before
                       initialization, WREADY only while a taken write expects beats,
                       B and R in acceptance order per ID and direction, RLAST exactly
                       on beat len, entries in use equal to open transactions, tracker
                       requests only for an entry not yet sent, read data and ends only
                       for an entry sent to the tracker.
FIFO                   Count in range, full and empty flags consistent, output held until
                       taken, and the output equal to the entry at the read pointer while
                       valid.
Top level              An Abort on SNP within the limit of the Bayburt-HN Interface
                       Specification, section 9.7, counted from the D0 of the deciding
                       lookup while SNP holds a credit and no other Abort waits, timed
                       only for abort requests that the abort engine takes.
====================== ==================================================================

13 Proofs
=========

13.1 Method
-----------

The properties of this section are proved with SymbiYosys on the RTL, either
at the sizes of the proof build (4 cores, 2 sets of 2 ways, 4 trackers) or on
one unit alone. A formal wrapper around the unit drives every input freely in
every cycle and states its assumptions about the environment. A bounded wait is
written as a counter that must stay below its bound, so every property is a
safety property, and the proofs hold for traces of any length by k-induction
or by property-directed reachability (pdr). Each property also has a concurrent
twin in the bound checker of the unit, which every simulation evaluates. The
twin of the held TxBegin bound is active at 2 sets only.

``make formal`` runs every proof in parallel, prints for each its status,
whether it is unbounded and its wall time, and fails unless every proof passes.
A proof that ends undecided, errors or runs past its time limit of 1,800 s fails.

13.2 Results
------------

The proofs and their results are listed below. The wall times were measured
by ``make formal`` with two parallel jobs on a shared 8-core machine at a load
average near 60, and the whole run took 2 min 37 s. The grant-queue proof was
timed later in a run of its own.

================= ================================================ ============== =========== ========
Proof             Property                                         Reach          Assumptions Time
================= ================================================ ============== =========== ========
conflict_arb      Every conflict between the requester and a live  unbounded,     A1 to A4    157 s
                  holder aborts one of them, and a holder is       k-induction,
                  aborted only on a conflict. Non-transactional    depth 3
                  and DMA requesters always win, and so does a
                  transactional requester under requester-wins.
                  A holder is aborted with cause DMA for a DMA
                  requester and CONFLICT otherwise. Under
                  older-wins the oldest live transaction never
                  loses to another transaction, including across
                  the timestamp wrap.
abort_cause       The D2 decision raises aborts only with cause    unbounded,     none        4 s
                  CONFLICT, CAPACITY, ATOMIC or DMA, the four that k-induction,
                  the abort engine encodes.                        depth 1
retire_wait       A retiring entry without an ack-table entry is   unbounded,     A5          2 s
                  granted within 2 x TRACKERS - 1 cycles, and one  pdr
                  with an ack-table entry within TRACKERS cycles
                  with room (section 4.5).
grant_queue_wait  A place of the grant queue, one per core, that   unbounded,     A6          4 s
                  is owed a grant is served before PLACES - 1      k-induction,
                  takes of other places (section 4.1).             depth 3
tx_hold           A held TxBegin is released after at most 57      unbounded,     A7 to A9    40 s
                  cycles in which no Abort of its core waits to    pdr
                  leave (section 11.6).
================= ================================================ ============== =========== ========

The wrappers start every proof from reset. The assumptions are listed below.

==== ==========================================================================
Name Assumption
==== ==========================================================================
A1   The start timestamps are constant for the trace, while the requester,
     the access and the holder vectors change in every cycle.
A2   Every live transaction started less than 2^31 ticks after a common base
     that may lie anywhere on the 32-bit circle, as the Bayburt-HN Interface
     Specification, section 9.2, requires.
A3   Speculative bits reach the arbiter only for live transactions, and a
     transactional requester is live.
A4   A DMA access is never transactional.
A5   An entry that asks to retire keeps asking, with the same ack-table need,
     until it is granted.
A6   No owed count of the grant queue saturates, which the tracker checker
     asserts. The count is 2 bits wide in the proof, because only saturation
     depends on its width. The owing place is registered from the place
     named a cycle ahead, as the tracker's allocation drives it.
A7   The pipeline takes an urgent scrub visit by its fourth urgent cycle,
     which the set interlock allows.
A8   The core answers an Abort with AbortAck as soon as the Abort has left the
     slice.
A9   Initialization is over. The proof has 2 sets, and other cores may hold
     TxBegins at any time.
==== ==========================================================================

The grant-queue induction rests on helper invariants that the line checker
also asserts in every top-level test. The queued places sit once each in the
slots from the head, a place is queued exactly while it is owed, the head's
place is kept beside its slot, and the owing place's membership copy is
current. For each queued place, the takes of other places since it was last
served plus its position in the queue stay below PLACES.

The directory ECC adds the two unit proofs below. They were not part of the run
whose times are given above, so only their properties and their intended reach
are listed.

================= ================================================ ==============
Proof             Property                                         Reach
================= ================================================ ==============
secded_code       For slots of 64 and 73 bits, every single-bit    unbounded, the
                  error of the slot or its check bits is           decoder is
                  corrected, with single set and double clear.     combinational
                  Every double-bit error sets double and clears
                  single, and a clean codeword passes unchanged
                  with both clear.
dir_ecc_store     A lookup whose set matches a store entry in D0   unbounded,
                  reads in D1 the row last written to that set,    pdr
                  and every lookup decides in D2 on that row with
                  single faults corrected. A row read from the
                  store is never cancelled, and no lookup of a
                  held set is. A fill takes one free entry, and
                  two valid entries never hold one set.
================= ================================================ ==============

Three bounds have no proof. The grant wait inside the tracker's allocation,
with the DMA port's place beside the grant queue, and the retire wait of the
two-level arbiters of builds above 16 trackers (tried at 24) did not finish
within 900 s of pdr. The held TxBegin bound is proved at 2 sets only.

The bounds in cycles also need the environment to move. Trackers must free and
cores must use or return their reservations for grants to be made, CompAcks
must arrive for an entry that takes an ack-table entry, and Aborts must leave
on SNP for a held TxBegin.

13.3 Top-level proofs
---------------------

The properties below are proved with SymbiYosys on the proof build, with no
further reduction of its sizes. Each proof has its own folder in ``dv/formal``
with its wrapper and file list. The modules that several proofs use are kept
once in ``dv/formal/common``, namely the slice environment, the two-cycle
reset, the mesh credit and AXI4 memory models, the pipeline model that the
tracker proofs assume, and the Abort records of the two abort-latency
proofs. The memory model is bound to the memory port, so the
slice-level proofs and the memory port proof assume the same memory. A proof is
unbounded when k-induction closes at the depth given, and bounded when it
checks every trace from reset up to that depth. Each property is also a
concurrent assertion of a bound checker, so every top-level test checks it in
simulation.

The slice-level environment encodes the rules below.

- The mesh sends a flit only while it holds a credit returned in an earlier
  cycle (Bayburt-HN Interface Specification, section 5.1), and keeps at most 4
  credits at the slice on each transmit channel.
- The memory takes AR, AW and W beats at any time, returns the two R beats of
  each ARID from the cycle after its AR, holds R and B until taken, and
  answers B only after both the AW and the last W beat of a write.
- The DMA slave and APB are idle, the strap is static, and reset lasts two
  cycles.
- REQ, RSP and DAT flits are otherwise free, so the core rules of the
  Bayburt-HN Interface Specification, section 8.4, are not assumed.

The 256-bit data of the line buffer, the write-back buffer, the memory read
path, the line operations and the DMA entries is cut and left free, because no
property depends on it. With the memory answering in the cycle after AR, a read
miss from reset has its REQ flit in cycle 5, its AR in cycle 9 and its last
CompData beat on ``m_dat`` in cycle 18, which is step 20 of a proof that starts
in reset. The first eviction insertion is reachable at step 23. Beyond about
25 steps the slice-level proofs no longer finish in a few minutes, so those
properties are also proved at the units that own them.

The eviction race of the Bayburt-HN Design Review, row 30, is closed by two
proofs. The pipeline proof shows, with every input free, that no two lookups
of one set are in D1 to D3, that a tracker lookup is never issued for a set in
flight, that each tracker result returns three cycles after its issue, and
that a victim comes from the set in D3 and is never the line of its own
lookup. The tracker proof assumes exactly these facts at its pipeline ports and
shows that no eviction insertion meets an entry whose lookup is in flight.

One active holder per line is also proved at the tracker, with the hazard CAM,
allocation, parking, the ack table and the eviction buffer in the proof and
every other port free. Besides the pipeline facts above, it assumes rules of
the directory that the tracker cannot see. A victim is never the line of a
locked tracker or of an ack-table entry, because a locked way is never chosen
and holds its locker's line. A victim is never a line already in the eviction
buffer, because an evicted line leaves the directory and returns only through
a lookup that waits behind its eviction entry. A lookup that takes an
ack-table entry also locks its way, an insertion finds a free eviction entry,
and an invalidation answer names an entry whose snoop has left.

The induction closes at k = 1 with helper invariants over the holders of each
line. Every line with busy trackers has one tail, its youngest tracker, and
nothing waits on it. Each holder has at most one waiter. A parked tracker
waits on the next older tracker of its line, and only the oldest busy tracker
of a line is active or waits on an ack-table entry, an eviction entry or a
tracker that retired in the last cycle. Such a waiter sees no other holder of
its line, and the retirement notice names the only ack-table and eviction
entries of the retired line. An active tracker meets an eviction entry of its
line only past D3 and then holds it as its shadow, and a tracker that takes an
ack-table entry is locked and has no shadow. The age order of the busy
trackers is total and transitive, and the pipeline holds exactly the lookups
of the last three cycles. The line checker asserts these invariants and the
rules above on victims and locks in every top-level test. It is bound at the
slice, not at the tracker, because the pipeline and eviction-buffer models of
the tracker's unit testbenches do not follow those rules.

The proofs are listed below. Run times are the processor time of one
``sby -f`` run, because the wall time on a shared machine varies with its load.

========================== ============================================= ============= ============================================ ========
Proof                      Property                                      Depth         Assumptions                                  Run time
========================== ============================================= ============= ============================================ ========
dir_pipe_interlock         No two lookups of one set in D1 to D3, no     unbounded,    none, every pipeline input free              3 s
                           issue of a set in D1 to D3, each tracker      k = 6
                           result three cycles after its issue, a victim
                           from D3's set and never its own lookup's line
tracker_evict_in_flight    No eviction insertion meets a tracker entry   unbounded,    pipeline timing and interlock as             24 s
                           whose lookup is in flight                     k = 16        dir_pipe_interlock proves them, other
                                                                                       tracker inputs free
top_evict_race             The same at the slice                         bounded, 25   slice environment                            40 s
tracker_one_active_line    One active tracker per line. It never meets   unbounded,    pipeline timing and interlock as             107 s
                           an ack-table entry of its line, and meets an  k = 1         dir_pipe_interlock proves them, the
                           eviction entry of its line only past D3 as                  directory rules above, eviction buffer in
                           its shadow. No two ack-table entries hold one               the proof, other tracker inputs free
                           line
top_one_active_line        One active tracker, ack-table entry or        bounded, 21   slice environment                            85 s
                           eviction entry per line
tx_engine_abort_latency    An Abort that the abort engine accepts is on  unbounded,    abort requests, TxBegin, Commit, Abort and   10 s
                           SNP within 12 cycles of its lookup's D0,      k = 20        AbortAck free, snoop flits held until taken,
                           unless SNP has no spare credit or another                   at most 31 SNP credits at the slice
                           Abort leaves first
top_abort_latency          The same at the slice                         bounded, 25   slice environment                            30 s
ingress_credits            REQ, RSP and DAT credits held by the mesh,    unbounded,    the mesh sends only with a credit            1 s
                           buffered, owed or on the credit wire add up   k = 8
                           to 8, 4 and 4
egress_credits             A flit leaves on SNP, RSP or DAT only with a  unbounded,    at most 31 credits at the slice              1 s
                           credit, and each counter equals the credits   k = 8
                           given less the flits sent
mem_port_read_after_write  An AR of a line never issues while a write    bounded, 12   one read per ARID, write-back lines          9 s
                           of the line waits for AWREADY or for its B                  reserved, written, then committed or
                                                                                       released, memory as above
tracker_one_answer         Each request the tracker takes gets exactly   unbounded,    a core reuses a tag only after its answer,   46 s
                           one answer, no answer goes to a request that  k = 3         WriteData only after its CompDBID and a
                           is not open, and an open request is held in                 send done only after its send has left the
                           exactly one place until its answer                          tracker, the source's one-hot copy agrees
                                                                                       with its number, DMA port idle, other
                                                                                       inputs free
========================== ============================================= ============= ============================================ ========

The abort proof also passes with a limit of 6 cycles and fails with 5, which
agrees with section 11.5. Within the 12 steps of the memory-port proof a read
of a line is taken while a write of that line awaits its B (step 10), but the
AR that follows the B is not reached, so that proof shows the read held and
not its later issue. Exclusive ownership at the mesh ports has no proof
yet, because the slice-level proofs end before a second request of a line can
complete.

The answer proof watches one request, whose source and tag are chosen freely
and fixed for the trace, and counts its answers. The answers are listed
below, and CreditGrant answers no request.

============================ ==================================================
Request                      Answer that ends it
============================ ==================================================
retried or malformed         RetryAck, or Comp with status ERR or NOTSUP
read                         CompData sent by the slice, or the snoop result
                             that reports the owner forwarded the line
WriteBack, WriteClean        CompDBID, or Comp
Upgrade, registration        Comp
far atomic                   the line operation that returns the old value, or
                             Comp FAIL (its CompDBID is not an answer)
============================ ==================================================

A request is held in exactly one place until its answer: the answer queue, the
request queue head or array, a tracker entry in a state before its answer, the
completion register, the response register or the data send register. The
induction closes with helper invariants that the tracker's answer checker
also asserts in simulation. Each entry state is one-hot and allowed for its class, only
atomics and accepted writes are answered CompDBID, every holding register
matches the entry it came from, the queue and answer queue counts agree with
their pointers, and the free place count equals the places less the busy
trackers and queued requests. The proof covers the requests that reach the
tracker. Requests that ingress answers itself (malformed requests, Evict,
TxBegin, Commit and Abort) and DMA accesses are outside it. Property-directed
reachability on the property alone gave no answer within 1,200 s.

14 Coverage
===========

Line and branch coverage are counted in Verilator, because the simulator
counts neither. Every test runs once in ``make test``, either in Verilator with
line and covergroup counting on or in the simulator without counts, as listed
below.

=========================================================== ========== =======
Suite                                                       Runs in    Counted
=========================================================== ========== =======
Top-level suite of the large and small builds               Verilator  yes
Unit testbenches that join a shipped build (section 14.2)   Verilator  yes
Top-level suite of the proof build                          simulator  no
Other unit testbenches                                      simulator  no
=========================================================== ========== =======

Verilator builds the top-level testbench once for each shipped build, and each
counted unit testbench once. Every test and seed then runs on those binaries,
and each run writes its own coverage data into the output folder of
``make test``. ``make coverage`` runs no test. It merges the data of all runs
of a build, and the figures are taken over the synthesizable RTL in ``rtl/``.
The bound checkers and the macro models are left out, because neither is
logic of the slice. ``make coverage`` fails when the data of ``make test`` are
missing, when a counted part of ``make test`` failed, or when a data file
cannot be read. A counted run that leaves no data file fails ``make test``.

14.1 Lines and branches
-----------------------

A line is a source line of a procedural block, and it is covered when a block
that contains it ran in at least one run. Continuous assignments carry no line
of their own, so the line figure is over the procedural code. A branch is one
arm of a decision. The arms that Verilator counts are listed below.

============================== ===================================================
Decision                       Arms counted
============================== ===================================================
``if`` with or without else    The taken and the not-taken arm, also when the
                               else is empty
``if`` ... ``else if`` chain   Each arm, and the final else whether written or not
``case``                       Each item, ``default`` included where written
Conditional operator           The true and the false operand
============================== ===================================================

A ``case`` without ``default`` has no arm for the values that it does not list.
Points are merged over instances and runs, so an arm of a module that is
instantiated several times is covered when any instance took it. Logic that a
build does not elaborate, such as the other sharer format, has no points in
that build.

14.2 Unit testbenches
---------------------

A unit testbench counts toward a shipped build when its design under test has
that build's parameters. Its points count only where the top-level testbench of
the build has the same point. The testbenches at proof sizes or at sizes of no
shipped build run in the simulator and are not counted. The assignment is
listed below, with the reason for each row in ``dv/coverage/units.list``.

========================================================== ===============
Unit testbenches                                           Build
========================================================== ===============
``tb_dir_pipe``, ``tb_dir_pipe_tx``, ``tb_dir_victim``,    large
``tb_sharer``, ``tb_lineop_large``, ``tb_scrubber``,
``tb_tx``
``tb_dir_pipe_small``, ``tb_dir_pipe_tx_small``,           small
``tb_sharer_small``, ``tb_lineop``, ``tb_data``,
``tb_front``, ``tb_conflict_arb``, ``tb_scrubber_small``,
``tb_tx_small``
``tb_dma_port``                                            large and small
Proof-size testbenches, ``tb_snoop_done``,                 none
``tb_tracker``, ``tb_tracker_lop``
========================================================== ===============

14.3 Cover bins
---------------

The covergroups of the testbench are counted in the same runs. Every bin must
be hit in each build, or be waived with a reason in
``dv/tests/cover_waivers.list``. When that list is missing, when the data hold
no covergroup, or when a waiver matches no unhit bin of its build, the check
fails. The cover properties of the bound checkers are
counted as well, and their hits are reported without a target.

14.4 Figures
------------

The target is at least 90 percent of the lines and at least 90 percent of the
branches of each shipped build, measured with the full top-level suite (every
test once, a random test on seed 1 and on the extra seeds that the list names)
and the unit testbenches of section 14.2 (seed 1). The
figures of the last run are in the measured results of the README, under
``make coverage``.

14.5 Exclusions
---------------

Lines and arms that cannot be reached in a build are listed with their reasons
in ``dv/coverage/exclusions.list``, by file and line, line range or pattern.
An entry that matches no point of a build that it names fails the report, so
the list cannot go stale. The list is empty, because both builds meet the
target without exclusions. ``make coverage`` lists the remaining misses in
``missed.txt`` in the output folder of each build.

15 Cover points
===============

The top-level testbench carries covergroups for the cases of the test plan.
They are sampled at each clock edge from the slice ports, read as the models
read them, and from the view of lines and transactions that the reference model
keeps, so no signal inside the slice is read. A point is named
covergroup.coverpoint.bin, and a bin of a cross joins the bins it crosses with
``_x_``. ``make coverage`` merges the runs of each build and fails on a point
that is neither hit nor listed, with its reason, in the cover waiver list of
the testbench. Each waiver reason comes from the Bayburt-HN Interface
Specification or from the entry formats of section 6.

Most points are one flit or handshake. The others are judged as follows:

- The directory state that a request finds is the holder set of the core
  agents, with its owner, when the request enters REQ. For a request that
  meets no other request on its line this is the entry that its lookup reads.
- A sharer-format transition is counted at the CompAck after a grant, from
  the holders of the line. Four holders in format 0 count as coarse, four with
  a live speculative reader among them as overflow, and three cores with live
  speculative reads in format 1 as speculative pointers exhausted and
  overflow.
- A conflict decision is judged from the Aborts that leave SNP from the
  request's entry until 32 cycles after its answer. At entry the model names
  the live transactions whose sets, or whose transactional requests already
  past REQ, conflict with the request and, where the line may be coarse or
  overflowed, the other ACTIVE transactions. The requester won when a
  transaction of the first group is aborted, and lost when an Abort of its
  own transaction leaves SNP between six cycles before its Comp FAIL and 32
  cycles after it. An abort of the second group, or a loss with the first
  group empty, is a false conflict. A loss is not counted when another
  request that entered between 256 cycles before it and the Abort could also
  have aborted the requester, and no decision is counted for a request during
  which POLICY was written.
- A RetryAck while no grant is owed or held and no DMA transaction is open
  shows that every tracker and request-queue entry is taken (Bayburt-HN
  Interface Specification, section 11).
- The state of a flushed entry is read from the eviction snoop that the flush
  sends, and an entry that sends none is I.
- Error codes are counted when software reads them from ERR_INFO.
- A directory error is counted when software reads the counter that reports
  it. Its kind is that of the counter that changed, and its source is the
  source that the test lets look the set up first after it placed the error.
- Requests for sets in which a test holds a directory cell stuck count as
  looked up together when they enter REQ within 8 cycles of each other. A
  flip counts as armed over an error when ECC_INJECT is armed as a request
  enters for a set that holds a stuck cell, or an error that no read of
  ECC_CE_INFO has named since it was placed.

The cover points and the tests that reach them on the large and small builds
are listed below.

================================================ ======================================== ==================================
Point                                            Shows                                    Tests
================================================ ======================================== ==================================
request_lookup.opcode_by_state                   each line request opcode against I, S or random, tx_random, atomic_ops,
                                                 E found at lookup                        requests_overtaken
sharer_format.transition                         pointer to coarse (large), overflow set, overflow_spec, overflow_writers
                                                 speculative pointers exhausted (small)
conflict_decision.policy_by_requester_by_outcome both policies, each requester class,     policy_matrix, tx_random_older,
                                                 won, lost and false conflict             tx_wrap, dma_vs_tx, atomic_tx,
                                                                                          overflow_writers
abort_cause.cause                                CONFLICT, CAPACITY, ATOMIC and DMA on    tx_capacity, atomic_tx, dma_vs_tx,
                                                 SNP, SELF and EVICT on REQ               self_abort_evict
corner_case.scenario                             Commit racing an Abort, eviction of a    commit_abort_race,
                                                 written line, timestamp wraparound,      evict_write_set, timestamp_wrap,
                                                 coarse overflow with speculative bits    overflow_spec, full_tracker_aborts
                                                 (large), full tracker with Aborts owed
retry_grant.step                                 RetryAck with every place taken,         retry, fairness,
                                                 CreditGrant, granted request,            full_tracker_aborts
                                                 CreditReturn
dma_response.direction_by_response               OKAY, SLVERR and DECERR on R and B       dma_errors, dma_mem_err
atomic_operation.opcode, .compare                each atomic opcode, compare-and-swap hit atomic_ops
                                                 and miss
flush_entry.entry_state                          flush of an I, S, E and live speculative flush_states, flush_capacity
                                                 entry
error_log.code, .overflow                        each code of ERR_INFO, and the overflow  malformed, axi_err, err_units,
                                                 bit                                      atomic_misaligned,
                                                                                          tx_begin_after_abort, dma_errors,
                                                                                          snoop_unexp_rsp,
                                                                                          ecc_poison_answers, ecc_stuck_bit
dir_error.source_by_kind                         corrected and uncorrectable directory    ecc_correct_sources,
                                                 error found by a request, an Evict, a    ecc_poison_answers, ecc_random
                                                 flush, a scrub visit and a patrol visit
reset_traffic.in_flight                          reset with core requests, transactions   reset_mid, tx_reset_mid,
                                                 or DMA transfers in progress             dma_reset_mid
corrected_row_store.pressure                     requests to two and to three or more     ecc_store_pressure,
                                                 sets with stuck cells together, a        ecc_store_churn, ecc_store_patrol,
                                                 second request to such a set, a request  ecc_store_flip
                                                 to one while patrol is on, and a
                                                 request while a flip is armed over an
                                                 error of its set
================================================ ======================================== ==================================
