========================
Bayburt-HN Design Review
========================

1 Review
========

The architecture was reviewed against the requirements before design work. The
review worked concrete cases through the architecture step by step. The cases
covered operations that meet on one state, full queues, errors and resets in
mid-operation, and the budgets. Each fault was shown with a failing case, and
the architecture was changed as the table of section 3 gives. Rows 1 to 13 are
the faults of that review. Rows 14 to 19 were found in later cases, rows 20 to
22 while the specification was written, and rows 23 to 25 by the protocol
models. Rows 26 to 28 are the faults found by the review of the request queue,
which changed rows 8 and 19, and rows 29 to 38 by the review of the far atomic
and DMA design. Row 39 was found by a top-level test, row 40 by the message
model with far atomics, row 41 by a top-level test that queues far more requests
than there are places, and row 42 by a seed sweep of the random tests. Rows 43
to 47 are the faults found by the review of the directory ECC design, and row
48 was found by the synthesis timing run.

2 Severity
==========

A fault is high when it can corrupt data, lose a cached copy from the directory,
hang the slice or miss a target. It is medium when it wastes a resource, needs a
rule for the cores, or holds only under a stated condition. It is low when no
data, cached copy or progress is at risk, as with a refused corner case of the
DMA port, an event logged twice, an undefined counter or a stale document. The fixes are part
of the Bayburt-HN Interface Specification and the Bayburt-HN
Microarchitecture.

3 Faults and fixes
==================

The failing cases, their fixes and their coverage are listed below. Coverage
names a top-level test of the test list, a unit testbench, a protocol model run
by ``make model``, a bound checker, or the synthesis run. Every named test
passed in the last run of ``make test``, and every named model run in the last
run of ``make model``, unless the row says that the case is open. The
pipeline model is explored to a depth of 30 steps, and the message model runs
one line at a time.

==== ================================== ======== ==================================== ======================
No.  Failing case                       Severity Fix, or reason for none              Covered by
==== ================================== ======== ==================================== ======================
1    Core A's Commit is answered        high     A Commit marks the core COMMITTING,  commit_abort_race,
     committed while a lookup that read          later lookups treat its bits as      pipeline model (30
     the live map before it has already          committed, and the Commit is         steps)
     decided that A loses. The abort is          answered only after every earlier
     dropped, a reader gets stale                lookup has left D3. An abort from
     memory data, and A keeps the only           one of them wins and the Commit is
     new copy with no directory entry.           answered FAIL.
2    A miss picks as victim a way whose high     Trackers past D3 and ack-table       locked_ways,
     line still waits for CompAck. The           entries lock their set and way.      flush_locked, pipeline
     back-invalidation overtakes the             Victim choice and flush skip locked  model (30 steps)
     requester's data, which then                ways, and a lookup with no unlocked
     installs the line with no                   victim is replayed.
     directory entry.
3    A read launches its memory read at high     A replay drops the early data, and   early_read_drop
     allocation while a miss just ahead          the request reads memory again after
     evicts the dirty line. The early            it wakes behind the eviction entry.
     data predates the owner's
     write-back and is returned stale.
4    Two misses to one set enter D0 in  high     No bypass. D0 holds a lookup while a set_conflict,
     consecutive cycles. The second              lookup of the same set is in D1, D2  scrub_neighbour,
     cannot see the first's entry,               or D3.                               pipeline model (30
     picks the same way and overwrites                                                steps), pipeline
     it.                                                                              checker
5    A capacity eviction aborts the     high     Every holder of a victim is          capacity_evict_readers,
     victim's speculative readers but            back-invalidated, except a           evict_write_set
     leaves their clean copies cached            speculative writer whose epoch was
     with no directory entry, so a               aborted, and the capacity abort is
     later writer never invalidates              sent as well.
     them.
6    After a split Commit outcome the   medium   Whether a requester holds a line is  owner_reread, message
     entry still names A as owner. A             known from its opcode only. A data   model
     discarded the line and reads it             read from a core the entry already
     again, gets no data and hangs.              names is served from memory and the
                                                 entry is rewritten.
7    Evicts that take a tracker for     high     Evict takes no tracker. It waits in  fill_rate
     five cycles, and are retried when           the Evict queue for a pipeline slot,
     trackers are full, cap the fill             is answered from D3 and is never
     rate at 0.438 and 0.164 fills per           retried.
     cycle.
8    With four reads outstanding per    high     A request queue of request-only      fill_rate, fairness
     core in the large build nearly              entries ahead of the trackers takes
     every read is retried, REQ would            requests while no tracker is free,
     need 1.35 flits per cycle, and              so reads are not retried until every
     fills top out at 0.33 per cycle.            place is taken. The fill targets are
                                                 measured with two reads outstanding
                                                 per core in both builds. Fairness
                                                 under retry is tested with more
                                                 requests than places.
9    Stalling a read behind a same-bank high     D0 takes another source instead of   fill_rate (lookups per
     write gives 0.889 lookups per               stalling. The scrubber visits only   cycle),
     cycle against 0.92 needed. A scrub          sets marked in the speculative set   short_transactions,
     pass over all 2,048 sets at one             map, at one slot in 16 cycles while  scrub_hold (TxBegin
     slot in 64 cycles takes 131,072             a TxBegin is held.                   held at the top level)
     cycles and holds TxBegin most of
     the time.
10   Live-map lookups, the              high     D1 does the tag compare, live-map    make synth. Open,
     fewest-holders minimum and the              lookups, holder counts and locked    because synthesis
     pseudo-LRU walk in series in D2             mask. The older-than vector is       misses the 1.875 ns
     need about 2.3 ns, and the                  computed in D0 and D1. D2 keeps hit  clock
     older-wins compares after the live          select, victim choice and the
     map 2.2 ns.                                 decisions.
11   Write-back lines held until the B  medium   Write-back data goes from DAT        wbb_full, raw_wot,
     response allow only 0.13 lines per          straight into a reserved write-back  writeback_rate
     cycle, and copying write-back data          line, which frees at its last W
     through the line buffer doubles             beat. The address stays in the write
     its port load.                              ordering table until B.
12   A core granted a retry credit      medium   The core returns an unneeded grant   retry
     aborts and never resends, so the            with CreditReturn.
     reserved tracker is never freed.
13   A transaction that lives longer    medium   No change. The requirements fix a    timestamp_wrap,
     than 2^31 timestamp ticks compares          32-bit timestamp compared modulo     tx_wrap
     as younger than newer ones under            2^31, so the window is a rule for
     older-wins.                                 the cores.
14   A read allocates with its line     high     When a line enters the eviction      evb_after_alloc,
     idle and launches its memory read.          buffer it is compared with every     pipeline model (30
     Before its lookup another miss in           tracker that has not passed D3. A    steps)
     the set evicts the line from a              match drops its early data, parks
     dirty owner, and the early data is          behind the eviction entry and reads
     stale.                                      memory again after the entry ends.
15   A WriteBack parked behind a DMA    high     A WriteBack or WriteClean gets       wb_parked, wb_race,
     write or atomic of the same line            CompDBID only if its lookup finds    dma_wb_parked,
     later writes its older data over            the sender still the owner.          atomic_wb_parked
     the newer data.                             Otherwise it gets Comp OK, and the
                                                 core drops the line (WriteBack) or
                                                 keeps what it has (WriteClean).
16   A line registered for a            high     On abort a core discards every line  abort_late_grant,
     speculative write is granted after          registered for a speculative write,  message model
     its transaction aborted. The core           written or not, including a line
     keeps it, but the directory treats          whose grant arrives after the Abort,
     the aborted writer as holding               which it discards after CompAck.
     nothing and never snoops it.
17   Core R holds S in a coarse entry   high     An Upgrade or TxRegWrite fails with  upgrade_stale,
     and sends Upgrade. Another request          Comp FAIL when the entry is coarse   upgrade_coarse,
     invalidates R, and other cores of           or does not name the requester. A    random_fast (large
     R's group read the line again, so           core whose copy was invalidated      build)
     the group bit names R once more.            while a TxRegRead was pending treats
     The Upgrade is granted and R would          its grant as failed, sends CompAck
     write a line it no longer holds. A          and reads the line again with a data
     registration can meet the same              read.
     case.
18   A core Evicts a clean line that    high     An Evict from a core with a live     evict_spec_reader
     its transaction read                        speculative bit on the line, or with
     speculatively. The entry drops the          an ACTIVE transaction while the
     core, and a later writer does not           entry has overflow set, aborts that
     see the conflict.                           core with cause CAPACITY.
19   With two reads outstanding per     high     Request queue ahead of the trackers  fill_rate (two reads
     core nearly every read is retried.          (64 entries large, 8 small). A place per core)
     Each fill then costs three REQ              is a tracker or a queue entry, and
     flits (read, resend, Evict), which          RetryAck is sent only when no
     caps the large build near 0.33              unreserved place is free. The queue
     fills per cycle, and a tracker              head takes a freed tracker within
     reserved for a grant idles for the          one cycle, so trackers never idle
     grant round trip.                           while work waits.
20   A forwarding owner's SnpResp is    high     The slice accepts a CompAck at any   compack_overtake,
     delayed behind its SnpData, and             time after the response it closes    message model
     the requester's CompAck arrives             has been sent or requested. A
     while the tracker is still active.          tracker that is still active records
     The CompAck is dropped as                   it and frees without an ack-table
     unexpected, and the ack-table               entry.
     entry that follows is never
     closed, so the line stays locked.
21   A CreditGrant overtakes the        high     RetryAck and CreditGrant leave the   retry, fairness
     RetryAck that caused it. The core           tracker through one queue, so a
     finds no retried request, returns           grant never overtakes its RetryAck,
     the grant, and then waits for ever          and the mesh keeps their order on
     for a grant for the retried                 RSP.
     request.
22   With 8 REQ slots and credits that  medium   Credits are exchanged with the       fill_rate
     take the 4-cycle mesh crossing in           adjacent mesh port, which uses a
     each direction, the credit loop is          credit in the cycle after it
     about 10 cycles and REQ carries at          arrives. This is a stated test
     most 0.8 flits per cycle, below             condition of the fill tests.
     the 0.90 that the large fill
     target needs.
23   An owner with a WriteBack          high     A core that has sent WriteBack       wb_after_fwd, message
     outstanding forwards the line and           serves no load or store from the     model
     keeps S. The WriteBack then                 line, and keeps the data only to
     removes it from the entry and is            answer snoops and to send WriteData.
     answered Comp OK. Before that Comp
     arrives another core upgrades and
     writes the line, and the old owner
     still serves loads from its stale
     S copy.
24   A transactional reader is recorded high     When overflow clears because the     overflow_reader_owner,
     only by the overflow bit. Its own           requester becomes the single owner,  overflow_outsider_owner,
     write or upgrade makes it the               the requester keeps a                message model
     single owner, overflow clears, and          speculative-reader bit if it was a
     its speculative read is no longer           holder and its transaction is
     recorded, so a later conflicting            ACTIVE.
     write is missed.
25   A lookup is replayed twice while   medium   A tracker never issues a second      pipeline model (30
     its dropped early read is still             read, and never frees, while a read  steps), tracker
     outstanding, and the tracker would          is outstanding. The dropped read's   checker
     issue a second read under the same          data is discarded when it returns.
     ARID into the same line-buffer
     slot.
26   The DMA port waits for a tracker   high     DMA accesses take a place in the     dma_places, tracker
     while the request queue never               same request queue, and count as     checker
     empties under fill traffic. Every           taken when they enter it. The DMA
     freed tracker goes to the queue             port waits in the grant queue when
     head and the DMA access is never            no place is free, and its entry
     accepted, or it takes a tracker             index travels in the request tag.
     ahead of an older core request of
     the same line.
27   Two trackers free in one cycle     medium   One count of places (busy trackers,  fairness, retry,
     while the queue is full and a               queue entries and reservations). The tracker checker
     grant is owed. One freed place is           queue takes a new tail in the cycle
     reserved, and a new request is              its head leaves, and a request that
     retried although the other place            finds the storage momentarily full
     is free and unreserved, or it must          waits at the REQ head instead of
     enter a queue that is still full.           being retried.
28   The fairness test offers more      medium   The fairness test offers more        fairness
     requests than trackers but fewer            requests than places and checks that
     than places, so with the request            RetryAck and CreditGrant occur. A
     queue no request is retried and             full tracker in the requirements is
     the test passes without any                 read as a tracker unit with no
     RetryAck.                                   unreserved place.
29   A DMA read of a dirty line reads   high     Far atomics and DMA accesses never   dma_read_dirty
     memory early. The SnpInv to the             read early, and a read that a snoop
     M owner never forwards, so the              answered with dirty data is made
     early data, older than the                  again behind that write.
     owner's stores, would be returned.
30   An atomic or DMA access misses     high     The eviction-insertion match of row  lineop_evict, tracker
     after its line was chosen as a              14 applies to every class that       unit test (before
     victim and reads memory before              reads memory, so the read is made    issue), evb_after_alloc
     the victim's dirty data is held.            after D3 behind the eviction.        for reads, proofs
                                                                                      dir_pipe_interlock and
                                                                                      tracker_evict_in_flight
                                                                                      for a lookup in flight
31   A full-line DMA write reads        high     The result line is reserved after    dma_full_after_dirty
     nothing, so no read orders it               the snoop, and a committed line
     behind the owner's dirty data,              waits for the lines of its address
     which could reach memory after              committed before it.
     the DMA data.
32   Whether an atomic belongs to a     medium   A core sends TxBegin only when none  atomic_tx
     transaction depends on when it is           of its atomics is outstanding, and
     looked up, because TxBegin,                 an atomic inside a transaction only
     Commit and Abort do not queue               after every TxBegin answer. The
     behind requests.                            answer tells the core the outcome.
33   "Live owner" is undefined for an   medium   A live owner is an E owner that      dma_read_dirty,
     ordinary owner, so its dirty data           remains a holder after the stale     atomic_ops
     could be dropped or a DMA read              and conflict steps of the lookup.
     could leave it in M unrecorded.
34   An unaligned INCR burst that       low      The line-crossing check uses the     dma_errors
     stays in its line by its beat               aligned start address.
     addresses is refused when
     measured from AxADDR.
35   A DMA memory-read error could be   low      It is logged once, as AXI_READ, and  dma_mem_err
     logged twice, and its read data             its R beats carry zero data.
     is unstated.
36   The DMA port's limits are open:    low      Every accepted transaction holds an  dma_ids, dma_errors
     entries for error and exclusive             entry until its last response, and
     transactions, when an entry                 R beats of one transaction are never
     frees, R interleaving.                      interleaved with another's.
37   Counters are undefined for         low      CNT_FILLS counts core reads only,    atomic_ops, dma_random
     atomics and DMA accesses.                   CNT_LOOKUPS counts atomics and DMA
                                                 accesses, CNT_EVICTIONS neither.
38   The Microarchitecture still        low      Sections 4, 8 and 10 describe the    none, documentation
     describes atomics on the line               line operations, the operand array
     buffer and the DMA port as a stub.          and the DMA port.
39   Under unbroken write-back traffic  high     A line operation that has lost four  lineop_wb_storm
     a far atomic or DMA write waited            cycles to inbound DAT holds the next (large), tb_lineop,
     for a free inbound DAT cycle, and           flit in its receive slot for one     tb_tracker_lop
     an atomic's operand steering                cycle, and an operand steer takes
     yielded to write-back steering,             the steering port in the cycle after
     so neither had a bound on its               it loses one (Microarchitecture,
     wait.                                       sections 8.2, 8.4 and 11.7).
40   A far atomic aborts its            high     A core keeps any copy it still holds atomic_fail_keeps_copy,
     transaction with cause ATOMIC, and          when its TxRegRead or TxRegWrite is  atomic_fail_keeps_owner,
     its Comp FAIL reaches the core              answered Comp FAIL. The slice        message model
     before the Abort. The core still            refuses a registration of a
     sees the transaction live, sends            transaction it has aborted and
     TxRegRead for a line it holds in            leaves the entry naming the core.
     M, is answered Comp FAIL and drops
     the line. The entry still names
     the core, so a later forward finds
     no data and the reader gets stale
     memory data.
41   With every place taken and a REQ   high     The tracker holds REQ for one cycle  retry_storm, tracker
     flit in every cycle, each new               after a grant could be decided, so   allocation checker
     request queues a RetryAck, the              the grant leaves behind at most four
     RetryAck queue never empties, and           queued answers (Microarchitecture,
     no credit grant is decided, so              section 4.1).
     freed places stay unreserved
     until the cores stop sending.
42   A lookup decides in D2 that core   high     An abort counts from the lookup that atomic_own_abort,
     C loses a conflict. C's own far             decides it. D2 checks, from          atomic_random seed 4,
     atomic looks up one or two cycles           registers, whether the requester's   dma_atomic_random
     later, still sees C's transaction           epoch has just ended by an abort in  seed 10, directory
     ACTIVE in its D1 snapshot, and is           D3 or in the dead map, and such an   pipeline and top-level
     answered Comp FAIL, while the               atomic looks up again and is         checkers, message
     engine drops its ATOMIC abort               performed (Interface Specification,  model
     because the CONFLICT abort ended            section 10, Microarchitecture,
     the epoch. The core sees Comp FAIL          section 9.2).
     with an Abort of another cause.
43   A directory cell is stuck. A       high     The corrected row of a cancel is     ecc_stuck_bit
     lookup finds the single-bit error,          kept in a corrected-row store of two
     is cancelled and writes the row             entries until the next lookup of
     back corrected, but the cell keeps          the set, which reads it from there,
     its wrong value. The lookup made            is never cancelled and reports the
     again finds the same error and is           error that the array still shows as
     cancelled again, so the request             a hard error (Microarchitecture,
     never completes.                            section 5.7).
44   The last visit of a scrub sweep is medium   The scrubber keeps one visit in      ecc_scrub_pass
     cancelled by a directory error.             flight, offers a cancelled visit
     The pass ends when the visit was            again, and ends a pass only when
     taken, so a set keeps stale bits            every visit of its sweep has
     of an ended epoch, a held TxBegin           completed without a cancel
     is released, and the reused epoch           (Microarchitecture, section 9.3).
     finds those bits live.
     Transactions are aborted by
     conflicts they do not have.
45   A core holds the lost line of a    high     In a set that holds a poisoned way,  ecc_poison_writeback
     poisoned way in M and writes it             a WriteBack or WriteClean that
     back. The WriteBack misses, is              misses reserves a write-back line
     answered Comp OK as any WriteBack           and is answered CompDBID, and its
     that misses, and the core drops             data is written to memory with the
     the only current data.                      entry unchanged (Interface
                                                 Specification, section 14.6).
46   Software flushes a poisoned way as high     Every core first writes back and     ecc_recovery
     soon as the fatal interrupt                 invalidates its lines of the slice,
     arrives. The set is open again              and only then is the poisoned way
     while a core still holds the lost           flushed. Until the flush, a request
     line in M, so a read of that line           that misses in the set changes
     by another core misses, is served           nothing and is answered with an
     stale memory data, and two cores            error (Interface Specification,
     then hold the line with no owner            section 14.6).
     recorded.
47   PATROL is set to a short period.   high     Periods below 64 cycles count as 64, fill_rate_patrol
     Patrol visits become urgent in              one patrol visit is in flight at a
     almost every cycle and take slots           time, and a visit is urgent only
     ahead of the Evict queue and the            after a further full period. Urgent
     tracker, so the fill rate falls             scrub and patrol visits take at most
     below its target.                           5 slots in 64, and the fill rate
                                                 with patrol at its shortest period
                                                 is a target (Interface
                                                 Specification, section 16,
                                                 Microarchitecture, section 5.9).
48   The fill choice of the             high     A fill takes a free entry, entry 0   make synth,
     corrected-row store took the D0             first, and depends on D3 alone,      tb_dir_ecc_store
     match of the same cycle, so the             because the entry that D0 matches is
     source choice of D0 drove the load          always valid (Microarchitecture,
     enable of every row register of             section 5.7). The source choice of
     the store, 1,024 per entry in the           D0, the abort and snoop vectors, the
     large build. The path had no                speculative set map and the
     margin, and its synthesized delay           check-bit encoder keep late selects
     moved by some 200 ps with                   off wide loads the same way (section
     unrelated logic.                            11.1).
==== ================================== ======== ==================================== ======================
