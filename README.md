# Bayburt-HN

Bayburt-HN is a directory home node for a 64-core coherent mesh. One slice owns
every 64-byte line whose address bits [8:6] match its strap, keeps a snoop
filter over every cached copy of those lines, serializes all requests to a line
in its transaction trackers, and reads and writes memory through one AXI4
master. DMA agents reach the same lines through an AXI4 slave, and software
configures the slice through APB4. The directory entry also carries the
speculative reader, writer, epoch and overflow fields that the transactional
memory support uses.

```
        REQ RSP DAT in                                         SNP RSP DAT out
              |                                                       ^
        +-----v------+     +--------------+     +------------------+  |
        | ingress    |---->| tracker      |<--->| directory        |  |
        | decode     |     | request queue|     | pipeline D0..D3  |  |
        | checks     |     | ack table    |     | sharer encoding  |  |
        +------------+     | grant queue  |     | conflict arbiter |  |
          |      |         +--------------+     +------------------+  |
          |      |            |    |   |           ^    |      |      |
          |      +------------|----|---|-----------+    |      |      |
          |   Evict queue     |    |   |                v      |      |
          |               +---v--+ |   |  +-------------+ +----+---+  |
          |               |snoop | |   |  | abort engine| | egress |--+
          |               |evict | |   |  | scrubber,   | +--------+
          |               |buffer| |   |  | maintenance,|      ^
          |               +------+ |   |  | registers   |      |
          |                        |   |  +-------------+      |
          |                        v   v                       |
          |   AXI4 slave  +---------+ +-----------------+ +----+--------+
          +-------------->| DMA port| | direct transfer |<-| memory port |<--> AXI4
                          +---------+ | line buffer     |  | WB buffer   |    master
                                      +-----------------+  +-------------+
```

## Features

- Four credit-based mesh channels (REQ, SNP, RSP and 256-bit DAT), with RSP
  and DAT always sunk, receive buffers, credit return and error completions
  for malformed requests.
- MOESI-class protocol with reads, upgrades, WriteBack, WriteClean and Evict,
  owner forwarding with write-back of dirty data, and CompAck locking.
- Transaction trackers (64 large, 24 small) behind a request queue (64 large,
  8 small) with an address-hazard CAM, in-order parking, an ack table, and
  RetryAck with oldest-first credit grants once every place is taken.
- Early memory read at allocation, dropped on replay, on owner forwarding and
  when the line enters the eviction buffer before the lookup.
- Four-stage directory pipeline over SRAM macros with a same-set interlock,
  bank avoidance, locked ways, victim choice that prefers ways without live
  speculative bits and then the fewest holders, and back-invalidation.
- Pointer-and-coarse (large) and exact-vector (small) sharer formats in an
  entry of at most 64 bits, with per-pointer speculative-reader bits and
  epochs, a speculative-writer flag and an overflow bit.
- Best-effort transactional memory: TxBegin, Commit, Abort and AbortAck, a
  transaction table with 32-bit start timestamps and 2-bit epochs, a conflict
  arbiter with requester-wins or older-wins chosen at run time, Aborts with a
  cause multicast on SNP ahead of snoops, capacity aborts, stale bits that die
  lazily, and a scrubber over the sets that carry speculative bits.
- Far atomics (swap, compare-and-swap, add, and, or, xor on aligned 8-byte
  words) executed at the home node once every cached copy is invalidated,
  with the operand in an array indexed by tracker, a line-operation engine
  that returns the old value and writes the new line through the write-back
  buffer, atomics to different lines in flight together and same-line atomics
  served in the order taken.
- I/O-coherent AXI4 256-bit DMA slave with DMA_ENTRIES transactions in
  progress (4 large and small), narrow and unaligned transfers within a line,
  writes merged by WSTRB with the current line, responses in order per ID,
  DECERR and SLVERR for transactions it does not serve, and exclusive accesses
  answered OKAY. DMA accesses take places like a core, invalidate the holders,
  and always win conflicts, aborting live transactions with cause DMA.
- AXI4 memory port with a write-back buffer filled straight from DAT, a write
  ordering table, and read-after-write and write-after-write ordering.
- Flush by set and way, and APB4 registers: identification, policy, scrub
  period, status, an error log that never drops an event silently, counters
  and interrupt, with a C header in `sw/bhn_regs.h`.

The specification is in `doc/` (interface, microarchitecture and design
review). Every feature it specifies is built.

## Builds

| Build | Cores | Sets x ways | Sharer format | Trackers | Request queue | DMA entries |
|---|---|---|---|---|---|---|
| large | 64 | 2048 x 16 | three 6-bit pointers, 16-bit coarse vector | 64 | 64 | 4 |
| small | 16 | 1024 x 8 | 16-bit exact vector, two speculative pointers | 24 | 8 | 4 |
| proof | 4 | 2 x 2 | either | 4 | 2 | 2 |

Each build is a set of parameter overrides of `bhn_top` in
`rtl/build_<build>.f`.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large, small and proof builds |
| `make elab` | synthesis lint of the large, small and proof builds: no latch, loop, undriven or multiply driven net |
| `make test` | unit testbenches and the top-level suite on every build, in the simulator |
| `make mutants-ci` | the mutant runs of the units that have joined CI (all of them) |
| `make model` | the Murphi models (outside CI; installs rumur) |
| `make synth` | synthesis and timing of the full-size builds (outside CI) |

`.ci/run` installs what it needs and runs lint, elab, test and mutants-ci.
The tools that run each step and their versions are listed in `tools/`.

## Measured results

The figures below were measured on this repository. Each row names the make
target that produced it.

| Figure | Large | Small | Target | Make target |
|---|---|---|---|---|
| Line fills per cycle, 120-cycle memory, conditions of interface specification section 16 (two reads per core) | 0.500 | 0.189 | at least 0.45 / 0.17 | `make test` (test `fill_rate`) |
| Line fills per cycle with one read per core | 0.460 | 0.115 | none | `make test` (test `fill_rate_1`) |
| Line fills per cycle with four reads per core | 0.337 | 0.189 | none | `make test` (test `fill_rate_4`) |
| Directory lookups per cycle at two reads per core | 1.000 | 0.378 | none | `make test` (test `fill_rate`) |
| Abort on SNP after the deciding lookup's D0, worst case, both policies | 6 cycles | 6 cycles | at most 12 | `make test` (test `abort_latency`) |
| Top-level test runs passed (proof build: 123 of 123) | 161 of 161 | 160 of 160 | all | `make test` |
| Unit testbench runs passed (seeds 1 to 3) | 84 of 84 | | all | `make test` |
| Directory entry width, from the parameters | 63 bits | 63 bits | at most 64 | `make lint` (elaboration check) |
| Directory macros | 32 x fakeram7_256x256 | 8 x fakeram7_256x256 | | `make synth` |
| Other macros (PLRU, line buffer, write-back buffer, request queue, operand array) | 8 x fakeregfile_128x64, 4 x fakeregfile_64x64, 6 x fakeregfile_32x46 | 1 x fakeregfile_128x64, 4 x fakeregfile_64x64 | | `make synth` |
| Worst setup slack at 1.875 ns, slow corner, ideal clock, no repair | −70.9 ps (2 endpoints) | −17.7 ps (20 endpoints) | at least 0 | `make synth` |
| Setup slack by the layout estimate of the same run | +2 ps | +7 ps | none | `make synth` |
| Cells / registers | 318,158 / 55,077 | 150,521 / 33,564 | | `make synth` |
| Mutants in the table (69 drawn, 4 lines gone), all units run in CI | 60 killed, 3 proved unobservable, 2 waived | | all killed or proved, at most 2 waived | `make mutants-ci` |
| Protocol model runs passed (message and pipeline models) | 6 of 6 | | all | `make model` |

## Known issues

Each line gives an open item and its reason. None of them fails CI.

- The line-operation engine serves one far atomic or DMA access at a time,
  about seven cycles each, which caps atomics and DMA accesses together near
  0.14 lines per cycle. No requirement sets a rate for them, and no test
  measures one.
- A line operation writes its result only in cycles that inbound DAT leaves
  free, and an atomic's operand steering yields to write-back steering, so
  under unbroken write-back traffic either can wait without a fixed bound.
- When an AW and an AR error of the DMA port fall in one cycle, the read's
  event is dropped from the error log with the overflow bit set, which the
  interface specification (section 14.5) allows, instead of being reported
  later.
- The eviction race of design review row 30 (an atomic or DMA access whose
  line becomes a victim after allocation) is built by the tracker's unit
  testbench only while the entry waits for issue, and by no top-level test.
  With an eviction inserted while the entry's lookup is in flight, which the
  set interlock keeps from arising in the slice, the tracker checker's
  one-active-entry-per-line assertion fires, so that variant stays behind a
  testbench option that is off.
- The DMA reference model places each DMA access in the golden order at two
  internal handshakes of the slice (the tracker taking the request and the
  line operation ending), so those two signal names are part of the
  testbench's view of the design.
- 533 MHz is not met at the synthesis gate. Before far atomics and the DMA
  port the large build missed by 17.9 ps and the small build met the clock.
  The new units first brought −186.7 ps (large) and −129.8 ps (small), and two
  rounds of fixes (address holding registers in the DMA port, the DMA port's
  place beside the grant queue, a registered stage in the line operations, the
  scrubber's group mask, two retire arbiters) bring `make synth` to −70.9 ps on
  2 endpoints in the large build (a tracker entry's state into the issue
  offer, and a write-back line flag into an entry) and −17.7 ps on 20
  endpoints in the small build (the grant queue's count into the tracker). The
  layout estimate of the same run meets the clock in both (+2 ps and +7 ps).
  The figure uses an ideal clock and estimated wires without sizing or
  buffering repair, and synthesis results move by up to about 100 ps after
  small unrelated edits. Placement, routing and the equivalence check have not
  been run, and there is no `make pnr` target yet.
- Three mutants survive every test and are proved unobservable instead: M42
  (a reset value of the scrubber's candidate set) and M47 (the holders of an
  invalid format 1 entry) by SymbiYosys miters, M56 (a generate condition) by
  sequential equivalence. M47's proof runs at reduced sizes (8 sets) and
  assumes a reset of at least two cycles. M16 and M25 stay waived.
- Line and branch coverage and the SymbiYosys proofs of the block are not set
  up yet.
- The Murphi models run at reduced sizes and have neither the request queue,
  retry, far atomics nor DMA. Interface specification section 18 lists what
  they leave out.
- The tracker's two retire arbiters bound the wait of an entry that takes no
  ack-table entry at about twice the number of trackers in grants, not once,
  and no unit test measures that bound.
- The 64-bit add of the atomic ALU synthesizes as a ripple of about 1.5 ns,
  so the line operation's compute stage meets the clock with little margin
  (its paths passed in the last run and missed by 22 to 36 ps in two earlier
  ones).
- The slice counts snoop responses per request and does not check which core
  sent each one.
- A snoop response that promises dirty data that never arrives holds its
  tracker for ever. This needs a core that breaks the protocol.
- The scrubber's hold of a TxBegin while its new epoch is not clean is checked
  by the engine's unit testbench and bound checker, but no top-level test has
  reached it.
- The abort engine sends any cause other than CONFLICT, CAPACITY and ATOMIC
  as DMA, and no assertion checks that the pipeline raises only these four.
- The reference model checks older-wins decisions only where no other live
  transaction could explain an abort, and bounds CNT_FALSE_CONFLICT instead of
  matching it.
- The port delays, clock uncertainty and drive in `syn/bhn.sdc` are
  assumptions, and the reset input reaches every control register unbuffered.
- The testbench's core agents do not forward data from S on a forward snoop,
  which no current test reaches.
