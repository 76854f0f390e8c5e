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
        | decode     |     | hazard CAM   |     | pipeline D0..D3  |  |
        | checks     |     | ack table    |     | sharer encoding  |  |
        +------------+     | grant queue  |     | PLRU, victims    |  |
          |      |         +--------------+     +------------------+  |
          |      |            |    |   |           ^    |      |      |
          |      +------------|----|---|-----------+    |      |      |
          |   Evict queue     |    |   |                v      |      |
          |               +---v--+ |   |  +-------------+ +----+---+  |
          |               |snoop | |   |  | maintenance | | egress |--+
          |               |evict | |   |  | registers   | +--------+
          |               |buffer| |   |  +-------------+      ^
          |               +------+ |   |                       |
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
- Transaction trackers (64 large, 24 small) with an address-hazard CAM,
  in-order parking, an ack table, RetryAck and oldest-first credit grants.
- Early memory read at allocation, dropped on replay, on owner forwarding and
  when the line enters the eviction buffer before the lookup.
- Four-stage directory pipeline over SRAM macros with a same-set interlock,
  bank avoidance, locked ways, tree PLRU victim choice and back-invalidation.
- Pointer-and-coarse (large) and exact-vector (small) sharer formats in an
  entry of at most 64 bits, with the speculative fields carried.
- AXI4 memory port with a write-back buffer filled straight from DAT, a write
  ordering table, and read-after-write and write-after-write ordering.
- APB4 registers: identification, policy, status, error log, counters and
  interrupt, with a C header in `sw/bhn_regs.h`.

The specification is in `doc/` (interface, microarchitecture and design
review). Section 17 of the interface specification lists the features that are
specified but not built yet.

## Builds

| Build | Cores | Sets x ways | Sharer format | Trackers |
|---|---|---|---|---|
| large | 64 | 2048 x 16 | three 6-bit pointers, 16-bit coarse vector | 64 |
| small | 16 | 1024 x 8 | 16-bit exact vector, two speculative pointers | 24 |
| proof | 4 | 2 x 2 | either | 4 |

Each build is a set of parameter overrides of `bhn_top` in
`rtl/build_<build>.f`.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large, small and proof builds |
| `make elab` | synthesis lint of the large, small and proof builds: no latch, loop, undriven or multiply driven net |
| `make test` | unit testbenches and the top-level suite on every build, in the simulator |
| `make mutants-ci` | the mutant runs that have joined CI |
| `make model` | the Murphi models (outside CI; installs rumur) |
| `make synth` | synthesis and timing of the full-size builds (outside CI) |

`.ci/run` installs what it needs and runs lint, elab, test and mutants-ci.
The tools that run each step and their versions are listed in `tools/`.

## Measured results

The figures below were measured on this repository. Each row names the make
target that produced it.

| Figure | Large | Small | Target | Make target |
|---|---|---|---|---|
| Line fills per cycle, 120-cycle memory, conditions of interface specification section 16 | 0.460 | 0.170 | at least 0.45 / 0.17 | `make test` (test `fill_rate`) |
| Directory lookups per cycle in the same run | 0.921 | 0.340 | none | `make test` (test `fill_rate`) |
| Write-backs per cycle, 120-cycle memory | 0.252 | 0.126 | none | `make test` (test `writeback_rate`) |
| Top-level test runs passed (61 large, 60 small, 42 proof) | 163 of 163 | | all | `make test` |
| Unit testbench runs passed (seeds 1 to 3) | 21 of 21 | | all | `make test` |
| Directory entry width, from the parameters | 63 bits | 63 bits | at most 64 | `make lint` (elaboration check) |
| Directory macros | 32 x fakeram7_256x256 | 8 x fakeram7_256x256 | | `make synth` |
| Worst setup slack at 1.875 ns, slow corner, ideal clock, no repair | −70.7 ps | +74.5 ps | at least 0 | `make synth` |
| Cells / registers | 197,970 / 37,499 | 92,298 / 20,716 | | `make synth` |
| Mutants killed, of 30 drawn | 26 killed, 2 waived, 2 survived | | 30, at most 2 waived | `make mutants` |
| Protocol model runs passed (message and pipeline models) | 6 of 6 | | all | `make model` |

The Abort latency target needs the abort and commit engine, which is not built,
so it has not been measured.

## Known issues

Each line gives an open item and its reason. None of them fails CI.

- Not built yet: transactional memory (TxBegin, Commit, Abort, AbortAck, the
  conflict arbiter, the abort and commit engine, the live map, epochs and the
  scrubber), far atomics, the I/O-coherent DMA port (it answers every burst with
  SLVERR) and flush by set and way. Their requests get the not-supported
  completion, as interface specification section 17 states.
- 533 MHz is not met at the synthesis gate in the large build after three
  rounds of fixes: the worst setup slack of `make synth` is −70.7 ps there,
  while the small build meets the clock with +74.5 ps. The failing paths of the
  large build run from the tracker entries' state through the response and
  send arbiters into the grant queue and the arbiter pointers (107 endpoints),
  plus one tracker-to-transfer path (−11.5 ps). The figure uses an ideal clock
  and estimated wires without sizing or buffering repair. Placement, routing
  and the equivalence check have not been run, and there is no `make pnr`
  target yet.
- Mutants M02 (round-robin pointer of the memory port's pending reads) and M07
  (line compare of the write ordering table) survive their tests. M02 changes
  only the order in which ready reads are issued, and M07 only matters when two
  writes to one line are in flight together, which the tests never create. The
  data-path share of the mutants stays out of CI until both have a test.
- The small build meets its fill target with no margin (0.170 against 0.17).
  With mesh crossings longer than the 4 cycles of the fill-test conditions the
  large build is expected to fall below 0.45 fills per cycle (design review row
  19, not measured). Sending granted requests on RSP and backing grants with
  request-only entries would relieve this and are not built.
- Line and branch coverage and the SymbiYosys proofs are not set up yet.
- Design review tests not yet written, all for features not built:
  commit_abort_race, flush_locked, scrub_neighbour, capacity_evict_readers,
  short_transactions, timestamp_wrap, abort_late_grant, evict_spec_reader and
  overflow_reader_owner.
- The Murphi models run at reduced sizes (one line per message-model run, and
  request budgets in the pipeline model). Interface specification section 18
  lists what they leave out.
- The slice counts snoop responses per request and does not check which core
  sent each one.
- A unit that raises a second error event while its previous one still waits
  to be logged can lose it without setting the error-log overflow bit.
- The snoop unit picks finished snoops lowest index first, so under a
  continuous stream of completions a high index could wait.
- A snoop response that promises dirty data that never arrives holds its
  tracker for ever. This needs a core that breaks the protocol.
- The port delays, clock uncertainty and drive in `syn/bhn.sdc` are
  assumptions, and the reset input reaches every control register unbuffered.
- The testbench's core agents do not forward data from S on a forward snoop,
  which no current test reaches.
