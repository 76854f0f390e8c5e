# Bayburt-HN

Release 1.0 with directory ECC

Bayburt-HN is a directory home node for a 64-core coherent mesh. One slice owns
every 64-byte line whose address bits [8:6] match its strap, keeps a snoop
filter over every cached copy of those lines, serializes all requests to a line
in its transaction trackers, and reads and writes memory through one AXI4
master. DMA agents reach the same lines through an AXI4 slave, and software
configures the slice through APB4. The directory entry also carries the
speculative reader, writer, epoch and overflow fields that the transactional
memory support uses. Every directory way carries a SECDED code, so a soft
error in the directory is corrected and a double-bit error is contained.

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
- SECDED on the directory arrays: a (72,64) Hsiao code per way slot in
  check-bit arrays beside each directory bank, syndromes in D1, a lookup that
  finds an error cancelled and its row written back corrected in D3, every
  source offered again, a corrected-row store of two entries that lets the
  second attempt complete over a stuck cell and reports it as a hard error,
  poisoned ways after a double-bit error with error answers for requests that
  miss beside them (WriteBack and WriteClean data still reach memory), a
  patrol scrub of every set at a programmable period, error injection by
  register, counters, the latest corrected error and a fatal interrupt.
- Snoop responses checked against each snoop's targets: a response from a core
  that was not snooped, or a second one, is logged as UNEXP_RSP.
- Flush by set and way, and APB4 registers: identification, policy, scrub and
  patrol periods, status, an error log that never drops an event silently,
  counters, error injection and interrupt, with a C header in
  `sw/bhn_regs.h`.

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
| `make test` | every test once (a random test on seed 1 and on the extra seeds its row in `dv/tests/tests.list` names, a unit testbench on seed 1): the top-level suites of the large and small builds and the unit testbenches that join their coverage in Verilator with coverage counting, and the proof build's suite and the other unit testbenches in the simulator |
| `make coverage` | line, branch and cover-bin figures of the large and small builds from the counts that `make test` left; runs no test, and fails when the counts are missing |
| `make sweep` | every random test on seeds 1 to 10 in Verilator (large and small builds) and on seeds 1 to 30 in the simulator (proof build), and every unit testbench on seeds 1 to 10, with the counts by build and the failures by test, build and seed (outside CI; `SWEEP_TESTS`, `SWEEP_SEEDS` and `SWEEP_UNIT_SEEDS` narrow it) |
| `make formal` | the SymbiYosys proofs of `dv/formal`, each unbounded or bounded at a stated depth |
| `make mutants-ci` | the mutant runs of the units that have joined CI (all of them) |
| `make model` | the Murphi models (outside CI; installs rumur) |
| `make synth` | synthesis and timing of the large and small builds, or of one with `BUILD=` (outside CI) |
| `make pnr` | synthesis, placement and routing of the large and small builds, or of one with `BUILD=`, each laid out whole at full size, so every unit is laid out; judged by the synthesis verdict of `make synth`, setup and hold at the WC and BC corners, router DRC, antenna violations and unrouted nets, then `make equiv` on the routed netlist and `make gatesim` on the synthesized one of each build; fails when any of them fails (outside CI) |
| `make equiv` | equivalence of the routed netlist, or with `EQUIV_FROM=synth` the synthesized one, with the RTL (outside CI) |
| `make gatesim` | top-level tests on the synthesized netlist, or with `GATESIM_FROM=routed` the routed one, from unknown register values: smoke, random and reset_mid on the small build, smoke on `BUILD=large`, and the registers that reset leaves unknown (outside CI) |

`.ci/run` installs what it needs and runs lint, elab, test, coverage, formal
and mutants-ci, and prints the log and time of each step. On four or more
cores lint, elab, test, formal and mutants-ci run side by side and coverage
follows test. On fewer cores the steps run one at a time. Each test runs once
in CI, in Verilator where its coverage is counted and in the simulator
otherwise.
The tools that run each step and their versions are listed in `tools/`.

## Measured results

The figures below were measured on this tree, except the seed sweeps, the
protocol models and the 2-core CI time, which were measured on earlier trees
(see their rows). Each row names
the make target that produced it. `make pnr` lays out the netlists of the
`make synth` run in the table.

| Figure | Large | Small | Target | Make target |
|---|---|---|---|---|
| Line fills per cycle, 120-cycle memory, conditions of interface specification section 16 (two reads per core) | 0.500 | 0.189 | at least 0.45 / 0.17 | `make test` (test `fill_rate`) |
| Line fills per cycle, same conditions, patrol at its shortest period (PATROL = 1, which counts as 64) | 0.500 | 0.189 | at least 0.45 / 0.17 | `make test` (test `fill_rate_patrol`) |
| Line fills per cycle with one read per core | 0.460 | 0.115 | none | `make test` (test `fill_rate_1`) |
| Line fills per cycle with four reads per core | 0.500 | 0.189 | none | `make test` (test `fill_rate_4`) |
| Directory lookups per cycle at two reads per core | 1.000 | 0.378 | none | `make test` (test `fill_rate`) |
| Abort on SNP after the deciding lookup's D0, worst case, both policies | 6 cycles | 6 cycles | at most 12 | `make test` (test `abort_latency`) |
| DMA port lines per cycle, 120-cycle memory, four accesses in flight: full-line reads | 0.027 | 0.027 | none | `make test` (test `dma_rate`) |
| DMA port lines per cycle, full-line writes | 0.143 | 0.126 | none | `make test` (test `dma_rate`) |
| DMA port lines per cycle, partial writes | 0.027 | 0.027 | none | `make test` (test `dma_rate`) |
| Top-level test runs passed, each test once (proof build, in the simulator: 95 of 96, with one listed known issue) | 145 of 145 | 143 of 144, with one listed known issue | all | `make test` |
| Unit testbench runs passed (seed 1): in Verilator (the benches that join coverage) / in the simulator (the others) | 17 of 17 / 16 of 16 | | all | `make test` |
| Line-operation results outstanding under unbroken inbound DAT | at most 8 cycles | | at most 9 | `make test` (unit test `tb_lineop`) |
| Directory entry width, from the parameters | 63 bits | 63 bits | at most 64 | `make lint` (elaboration check) |
| Line coverage of `rtl/*.v`, top-level suite and the build's unit testbenches | 4,035 of 4,125 (97.8 %) | 3,986 of 4,063 (98.1 %) | at least 90 % | `make coverage` |
| Branch coverage, same runs | 1,557 of 1,595 (97.6 %) | 1,547 of 1,576 (98.2 %) | at least 90 % | `make coverage` |
| Cover bins hit, with the rest waived in `dv/tests/cover_waivers.list` | 186 of 204, 18 waived | 186 of 204, 18 waived | all hit or waived | `make coverage` |
| Proofs passed at the proof build, on the tracker or on one unit (14 unbounded, 4 bounded at depths 12 to 25, none left out) | 18 of 18 | | all | `make formal` |
| Directory macros, data / check bits | 32 x fakeram7_256x256 / 32 x fakeram7_256x32 | 8 x fakeram7_256x256 / 8 x fakeram7_256x32 | | `make pnr` |
| Other macros (PLRU, line buffer, write-back buffer, request queue, operand array) | 8 x fakeregfile_128x64, 4 x fakeregfile_64x64, 6 x fakeregfile_32x46 | 1 x fakeregfile_128x64, 4 x fakeregfile_64x64 | | `make pnr` |
| Worst setup slack at 1.875 ns, slow corner, ideal clock, wires from the die area, no repair (the synthesis verdict), netlist built for 92 % of the period | +97.3 ps (see known issues) | +139.9 ps | at least 0 | `make synth` |
| Setup slack by the layout estimate of the same run, at the full period | +171 ps | +161 ps | none | `make synth` |
| Cells / registers | 410,712 / 65,331 | 180,216 / 37,963 | | `make synth` |
| Routed setup WNS / TNS at WC | +76.6 ps / 0 ps | +248.4 ps / 0 ps | at least 0 | `make pnr` |
| Routed hold WNS at WC | +49.9 ps | +39.8 ps | at least 0 | `make pnr` |
| Routed setup WNS at BC | +574.6 ps | +678.7 ps | at least 0 | `make pnr` |
| Routed hold WNS at BC | +17.8 ps | +16.0 ps | at least 0 | `make pnr` |
| Hold buffers inserted by the layout, share of instances (see known issues) | 13,268 of 487,873 (2.7 %) | 10,458 of 207,706 (5.0 %) | a few percent at most | `make pnr` |
| Core area / utilization | 420,869.8 um2 / 39.6 % | 149,114.9 um2 / 36.9 % | | `make pnr` |
| Router DRC violations / antenna violations / unrouted nets | 0 / 0 / 0 | 0 / 0 / 0 | 0 | `make pnr` |
| Verdict of `make pnr` (synthesis verdict, routed checks, equivalence, gate-level tests) | pass, in a run of both builds whose small layout, at 36 % utilization, left 245 router faults | pass, in `make pnr BUILD=small` at 35 % utilization; the run of both builds was not repeated after that change | pass | `make pnr` |
| Layout run time on four cores: large beside a CI run on the same eight cores, small beside another small layout | 3,512 s | 384 s | | `make pnr` |
| Equivalence of the routed netlist with the RTL, macros compared at their pins | equivalent, 82 macros | equivalent, 21 macros | equivalent | `make pnr` (step `make equiv`) |
| Gate-level tests from unknown register values on the synthesized netlist (large: smoke; small: smoke, random, reset_mid), control outputs known after reset | 1 of 1 | 3 of 3 | all | `make pnr` (step `make gatesim`) |
| Register bits unknown after 8 reset cycles with other inputs unknown, reset testbench / reset check, synthesized netlist | 33,739 / 33,739 | 27,689 / 27,689 | no control register (see Microarchitecture section 2.1) | `make pnr` (step `make gatesim`) |
| Mutants in the table (82 drawn, 7 lines gone, 75 rows), all units run in CI | 69 killed, 4 proved unobservable, 2 waived | | all killed or proved, at most 2 waived | `make mutants-ci` |
| Seed sweep of `ecc_random` on the proof build, seeds 1 to 30, in the simulator, on the tree before the holder rule of interface specification section 9.4 and the output hold budget | | | all | `make sweep-top SWEEP_TESTS=ecc_random SWEEP_SEEDS=proof=30`: 30 of 30 |
| Seed sweep of every random test of the suite on the release 1.0 tree (25 on the large and small builds, 24 on the proof build), seeds 1 to 10 (large, small, in Verilator) and 1 to 30 (proof, in the simulator) and the extra seeds of the list, 74 min 25 s on two and then three cores beside other work; proof build 720 of 720. Not run on this tree. | 252 of 252 | 252 of 252 | all | `make sweep` (part `sweep-top`) |
| Unit testbench runs of the seed sweep on the release 1.0 tree, seeds 1 to 10: in Verilator (the benches that join coverage) / in the simulator (the others). Not run on this tree. | 166 of 170 (4 wall-clock time-outs, see known issues) / 110 of 110 | | all | `make sweep` (part `sweep-unit`) |
| Protocol model runs passed on the release 1.0 tree (message and pipeline models, each within the 300 s limit, 12 min 34 s for the nine on two cores; longest `msg_tx_older` 125 s, `msg_tx_requester` 80 s, `msg_dma` 80 s). The models are unchanged. | 9 of 9 | | all | `make model` |
| CI run on a clean clone with an empty HOME, all passing, eight cores, steps side by side: on this tree, with the layouts of `make pnr` running on the same machine for the whole run (lint 1,257 s, elab 231 s, test 3,164 s, then coverage 44 s, formal 1,923 s, mutants-ci 1,090 s) / on the release 1.0 tree (lint 772 s, elab 180 s, test 1,485 s, coverage 47 s, formal 892 s, mutants-ci 698 s) | about 54 min / 25 min 34 s | | about 30 minutes on 8 cores | `.ci/run` |
| CI run on two pinned cores, steps one after another, on the tree before the RTL style edits, the script changes and the large layout settings of release 1.0, with the release 1.0 tests (lint 70 s, elab 4 s, test 4,856 s, coverage 44 s, formal 428 s, mutants-ci 496 s). Not run on this tree. | 98 min 22 s | | inside 120 minutes on 2 | `.ci/run` |

## Known issues

Each line gives an open item and its reason. None of them fails CI.

- The worst setup slack of the synthesis verdict moves by about 100 ps
  between netlists of nearby RTL. Synthesis trades spare time for area up to
  the period that it builds for, and the verdict times unbuffered wires from
  the die area, which the estimate that synthesis builds to does not. The
  netlist is therefore built for 92 % of the period, and the verdict times
  the full period. On this tree `make synth` gives +97.3 ps in the large
  build (D2's locked ways into D3's abort flag) and +139.9 ps in the small
  one (the Abort pair choice). Built for 95 % of the period, the same RTL gave
  +6.4 ps in the large build (a record's answer flag into the answer
  register), so the margin belongs to this netlist and is not assured for
  later RTL. The families under +150 ps in the large build, by the 1,000
  worst endpoints of its report, are D2's locked ways into D3's abort flag
  (+97.3 ps), the Abort pair choice (+114.5 ps), the DMA join flag into the
  grant queue's owed counts (+127.1 ps), ARREADY into the memory read's new AR
  line (+130.8 ps) and BID into the write ordering table's B match
  (+136.7 ps). The memory and DMA ports were not changed for timing on this
  tree.
- The transaction records' answer arbiter (`bhn_tx_rsp`) repeats the
  round-robin logic of the shared tracker arbiter, because it keeps a copy of
  its output valid flag for each span of 16 records, which the shared
  arbiter has no port for.
- The large build's directory arrays sit in rows along the bottom and top
  core edges, ordered so that the eight arrays of one 256-bit column of the
  row sit side by side, each east of a 14 um channel that holds no cell rows
  (`syn/layout/macro_place_large.tcl`, `syn/layout/config.mk`). With the
  release 1.0 netlist, 12 um channels with cells in them failed global
  routing after timing repair, and 14 um channels with cells in them left 74
  shorts and spacing faults on M6. Each check-bit array sits on the core side
  of the directory array that holds the same four ways, 2.4 um from it, and
  the strip that the check-bit arrays share holds no cell rows either
  (row-cut halo 22 um). To leave room for the register-file columns between
  the strips, the core grew from 479.52 to 555.12 um in height (758.16 um
  wide, 15.8 % more core area). The floorplan still overflows at global
  routing (1,419 gcell edges over their adjusted capacity at the end of the
  first global route of the layout in the table), and detailed routing
  clears it. A wider
  core with the columns beside the strips would add about 5.7 % area instead
  but packs the cells about 50 % denser, and was not tried.
- The small build's macros are placed by script
  (`syn/layout/macro_place_small.tcl`): two rows of four directory arrays
  with their check-bit arrays from the west edge and one east column of the
  pseudo-LRU and line-buffer arrays. Its routed setup slack is +248.4 ps on
  this tree, against +502.0 ps with the macro placer of release 1.0. At 40 %
  core utilization the layout of the previous tree ended with 289 router
  faults on M4 (spacing, shorts and end-of-line rules), and at 36 % that of
  this tree ended with 245 on M4 and M5 beside the east ports, so the small
  build is laid out at 35 %.
- The port delays count from the clock at one register
  (`u_regs.flush_start_reg`), which stands for the neighbours' registers on
  the same tree. In the routed builds of `make pnr` on the previous tree,
  read from their final databases, its clock arrives 4 ps after the median register at WC and 2 ps
  before it at BC in the small build, with every register's within 25 ps of
  it, and 9 ps (WC) and 6 ps (BC) before the median in the large build, with
  every register's within 39 ps of it. A tree that puts that register at one
  extreme would shift every port path by up to that spread, and synthesis
  only warns if the register's name is gone.
- Both ends of every port keep one hold budget of 5 % of the period
  (93.75 ps, interface specification section 3), so every registered output
  is held by hold buffers until that time after the clock edge. The layouts
  of this tree insert 13,268 (large) and 10,458 (small, 5.0 % of its
  instances) hold buffers, against 1,362 and 893 in the layouts before this
  budget, whose constraints checked no minimum time at the outputs. Routed
  and extracted, the outputs came out 20 to 45 ps earlier at BC than the
  repair estimated (the large build ended at −24.5 ps on an egress flit bit),
  so the layout repairs the outputs once more with 60 ps beyond the hold
  margin, after global routing in the large build and after the clock tree
  in the small one (`syn/layout/hold_outputs.tcl`).
- Each macro has one Liberty view, which the layout uses at both WC and BC.
- The gate-level test runs without the bound checkers, with a stand-in for the
  top-level checker, so the abort-latency test cannot run at gate level. The
  large build's netlist runs the smoke test only, and `make pnr` runs the
  gate-level tests on the synthesized netlists, not the routed ones.
- The line-operation engine serves one far atomic or DMA access at a time,
  about seven cycles each and eight for an atomic, which caps atomics and DMA
  accesses together near 0.14 lines per cycle. `dma_rate` measures the DMA
  port at 0.143 lines per cycle for full-line writes in the large build, at
  that cap. Full-line reads and partial writes reach 0.027, because each of
  the four DMA entries waits about 145 cycles for the 120-cycle memory read,
  and full-line writes in the small build reach 0.126, held by its 16 memory
  writes waiting for their response. No requirement sets a rate for them.
- The bound on a line operation's wait behind inbound write data is shown at
  the top level by `lineop_wb_storm` in the large build only (slowest
  operation 203 cycles, limit 864, inbound DAT 98 % of cycles). The small
  build reaches about 80 % inbound DAT and the proof build about 9 %, so the
  test cannot make the traffic unbroken there, and both runs are listed in
  `dv/tests/known_issues.list`. The operand steer's one-cycle bound is
  exercised in the tracker unit testbench at a contention depth of three
  reservations only.
- The DAT receive buffer of four flits, which lets a line operation hold
  inbound DAT, adds about 830 registers.
- When cores queue far more requests than there are places, every place can
  become reserved for granted requests that wait on REQ behind the cores' own
  new requests. The slice then retries every new request until the granted
  requests arrive (about 1,900 cycles in the large build in `retry_storm`),
  and a DMA access waits in the grant queue meanwhile. The slice follows
  interface specification section 11 here, and shortening the wait would need
  a cap on reservations or a core rule.
- When an AW and an AR error of the DMA port fall in one cycle, the read's
  event is dropped from the error log with the overflow bit set, which the
  interface specification (section 14.5) allows, instead of being reported
  later.
- The DMA reference model checks at the ports only, so the order of a DMA
  access against core requests taken between its address (or last W beat) and
  the cycle it takes its place is not checked.
- One active holder per line is proved unbounded at the tracker (k-induction),
  assuming directory rules the tracker cannot see: a victim is never a locked
  line, an ack-table line or a line already in the eviction buffer, and a
  lookup that takes an ack-table entry locks its way. The line checker asserts
  these rules in every top-level test, but the directory pipeline has no proof
  of them, and the line checker runs only at the slice, because the tracker's
  unit testbenches do not follow its pipeline and eviction-buffer rules.
  Exclusive ownership at the mesh ports has no proof. The slice-level proofs
  end at about 25 cycles from reset, before a second request of a line can
  complete. The slice-level proofs of the eviction race, one active holder
  per line and the abort latency are bounded at depths 25, 21 and 25, assume
  no core rules and keep DMA and APB idle. The memory port's read-after-write proof is bounded at
  depth 12 and never reaches a read's AR after its write's B.
- The grant wait is proved for the grant queue alone, with 2-bit grant counts;
  the allocation-level proof with the DMA port's place did not finish in 1,200
  s. The retire wait is proved at 4 trackers, and the two-level retire
  arbiters of more than 16 trackers have no proof (a 24-tracker run did not
  finish in 900 s). The held-TxBegin bound of 57 counted cycles is proved at
  2 sets only, and its checker twin runs only in the proof build.
- Exactly one answer per request is proved at the tracker only, with the DMA
  port idle, a core that reuses a tag only after its answer, and WriteData and
  send completions that follow their CompDBID and send. Requests that ingress
  answers itself (malformed requests, Evict, TxBegin, Commit and Abort) and
  DMA accesses have no such proof, and neither does the answer's arrival,
  which needs the pipeline, memory and cores to move. The simulation twin
  keeps its own copy of the request queue rows, because the queue array is a
  macro in the large build, and it watches one request at a time.
- The tracker's replay of an entry whose line enters the eviction buffer after
  its lookup was issued is proved unreachable (design review row 30) and is
  exercised by no test.
- Four mutants survive every test and are proved unobservable instead: M42
  (a reset value of the scrubber's candidate set) and M47 (the holders of an
  invalid format 1 entry) by SymbiYosys miters, M56 (a generate condition) by
  sequential equivalence, and M72 (the initial value of the code's column
  table, which every slot overwrites) by equivalence at 64, 73 and 120 data
  bits. M47's proof runs at reduced sizes (8 sets), assumes a reset of at
  least two cycles and replaces the row check by an error-free stand-in
  (`dv/mutants/M47_sby/dir_ecc_clean.v`), because the miter with the code
  trees did not finish in 25 minutes. M16 and M25 stay waived.
- The conflict-decision cover points are inferred from Aborts on SNP and the
  reference model's live sets, not from the slice's own decision, and the
  directory state of the request cover point is the core agents' holder set
  when the request enters REQ. The point for overflow cleared by the scrubber
  is waived in both builds, because interface specification section 9.4 lets
  overflow clear only when the holder set is emptied or replaced by one owner,
  which a scrub visit never does.
- Line coverage counts procedural code only, because Verilator gives
  continuous assignments no line points. The proof build's top-level suite and
  the proof-size unit testbenches run only in the simulator, not in Verilator,
  and in CI the large and small suites and the counted unit testbenches run
  only in Verilator. A difference between Verilator and the simulator on those
  is seen only by `make sweep`, which runs the random tests alone.
  Verilator 5.052 shares a task's variables across concurrent calls when the
  task contains a nested fork. Every testbench file under `dv/` was searched
  for a task with a fork that is called from concurrent processes, and none
  was found.
- The unit testbench `tb_dir_pipe_proof_fmt1` fails on seed 3 in Verilator
  (its own goal "case never reached: wb_remove" at cycle 20,021), because
  Verilator's random stream misses that case. It passes on seeds 1 to 10 in
  the simulator (`make sweep`), where CI runs it, and joins no coverage build.
- The conflict arbiter's proof (k-induction at depth 3) takes about 160 s
  alone and ran past 600 s beside the other CI steps on six cores, so the
  proofs' wall-clock limit is 1,800 s. It still ran past 1,800 s in a CI run
  on four pinned cores whose first 20 minutes shared those cores with a seed
  sweep, so a machine of four to six cores that is busy with other work can
  fail the formal step for time.
- `scrub_hold` reaches the TxBegin hold in the large and small builds only,
  because the two sets of the proof build make a scrub pass too short.
- `atomic_fail_keeps_copy` cannot force the message model's counterexample
  order exactly. After a refused TxRegRead the core retries with
  TxReadShared, as interface specification section 8.4 requires while its
  transaction looks live, so the test has one more refused request than the
  scenario. In both this test and `atomic_fail_keeps_owner` the Abort is
  delayed by holding snoops at the core, not in the mesh.
- The Murphi models run at reduced sizes and have neither the request queue
  nor retry. Far atomics and DMA are in the message model at one line and two
  cores, beside a live transaction one at a time. Interface specification
  section 18 lists what the models leave out.
- A snoop response that promises dirty data that never arrives holds its
  tracker for ever. This needs a core that breaks the protocol.
- A CONFLICT abort with no true conflict must hit a core that the directory
  may name on some line while its transaction is live, or the reference model
  reports an error. The model's record of who may be named is lenient: it
  never clears a coarse group that a line has had, a core snooped out while
  its own request is pending counts as named, and an abort through a kept
  reader bit that the slice counts as true rather than false is caught only
  by the bound on CNT_FALSE_CONFLICT. The random tests did not form the case
  of a live core that takes an overflowed line it never held and is then
  aborted (seeds 1 to 16 of six transactional random tests and seeds 1 to 4
  of four more, large and small builds, run against the design before the
  holder rule of interface specification section 9.4), so
  `overflow_outsider_owner` alone exercises it. The proof build cannot form
  it, because its four cores each have a coarse group of their own.
- The reference model checks older-wins decisions only where no other live
  transaction could explain an abort, and bounds CNT_FALSE_CONFLICT instead of
  matching it.
- The testbench's core agents do not forward data from S on a forward snoop,
  which no current test reaches.
- `dv/tests/known_issues.list` names a test and a build, not a seed, so any
  failing seed of a listed test and build is taken as known.
- A core Abort that reaches the slice while the core's far atomic is in D2 or
  D3 leaves the atomic answered Comp FAIL with no Abort of cause ATOMIC, which
  interface specification section 10 allows. The replay of an atomic behind
  its core's slice abort has no cover point. `atomic_own_abort` and the extra
  seed 4 of `atomic_random` exercise it.
- The unit testbench `tb_dir_pipe_tx` runs for 120 to 165 s in CI against the
  unit runs' wall-clock limit of 300 s. In the release's unit seed sweep its
  seeds 7 to 10 passed that limit on a core shared with other work, and a
  rerun of seeds 1 to 3 beside a CI run passed in 290 to 298 s. Seeds 7 to 10
  were not run again on an idle machine.
- A stuck directory cell is corrected and reported again at every lookup of
  its set, because a corrected-row store entry serves only the next lookup of
  its set. Each such lookup takes two attempts and counts one corrected and
  one hard error. With more than two rows that hold stuck cells looked up at
  once, a lookup can take more than two attempts, since the store has two
  entries (Microarchitecture section 5.7).
- The corrected-row store proof (`dir_ecc_store`) runs on the row check
  alone, with one D0 source, 8-bit slots and 2 and 4 sets, assumes at most
  one wrong bit per way's codeword in each read, and does not cover the
  pipeline's five-source store compare or its wiring of a cancel's corrected
  write, which `tb_dir_ecc`, the pipeline's unit testbenches and the
  top-level tests exercise. The lookup that reads a held entry is the only
  one of its set in D1 to D3 and is never cancelled (the proof asserts the
  second), so the only write that meets a held entry is that lookup's own,
  which frees it. The store's update of a held entry by a write and its
  invalidation by an injected write therefore change nothing that is read
  later, and the cancel of a held set is never reached. They stay as a guard
  against a fault of the set interlock. The
  held-TxBegin proof takes every scrub visit as completed three cycles after
  it is taken, so the 57-cycle bound holds only while no visit is cancelled.
- The top-level store tests (`ecc_store_pressure`, `ecc_store_churn`,
  `ecc_store_patrol`, `ecc_store_flip`, `ecc_store_flip_stuck`) cannot show
  from the ports that a store read and a store fill fell in one cycle. The
  unit testbench `tb_dir_ecc_store` requires that case and counts it. Stuck
  cells need the directory macros, so only `ecc_store_flip` runs in the proof
  build. Two points of interface specification section 15.3 were found
  unclear by these tests and are not yet mended: read literally, the section
  would keep the patrol on a set whose every visit finds an error (the slice
  moves on after the hard-error visit, as Microarchitecture section 5.9
  gives), and it does not say whether a single-bit correction sets
  IRQ_STATUS[0], so the tests do not check it.
- `ecc_scrub_pass` holds a cell stuck in the last marked set for the whole
  hold window, so every visit of that set is cancelled once, but it does not
  force the cancelled visit to be the one that would have ended the pass.
- Error injection reaches slot bits 0 to 63. The proof build's format 0 slot
  is 73 bits wide, so its epoch, speculative-writer and overflow fields
  cannot be flipped, and `ecc_correct_fields` covers them in the large and
  small builds only.
- The directory error cover point infers the source that found an error from
  the ports and registers, and counts a hit only when a single source could
  have looked up the set since the error was placed. The patrol checker's
  cover property for an urgent patrol visit is not hit in the small build
  (cover properties are reported only).
- The snoop unit keeps the owed targets of every snoop in its own register
  per entry, 4,608 registers in the large build (72 entries of 64 cores),
  because the table is read whole in every cycle.
- The protocol models have no directory errors, poisoned ways or patrol.
- The gate-level runs leave out the testbench's access to the directory
  macro storage, which the stuck-cell and scrub-pass tests use, because the
  netlist keeps no RTL hierarchy. Those tests do not run at gate level.
- The 2-core CI time was not measured on this tree. The last 2-core run
  (98 min 22 s, 22 minutes inside the limit) was made on the tree before the
  RTL style edits, the script changes and the large layout settings of
  release 1.0. Its critical path was the two Verilator testbench builds
  (1,918 s for the large build and 1,212 s for the small one), followed by
  the runs of the large build. The directory ECC adds 20 top-level test runs
  in Verilator (each under a minute except `ecc_correct_fields`, 150 s in the
  large build), five unit testbenches, two proofs (about 2 minutes alone)
  and nine mutant rows, so the 2-core run is expected to come closer to the
  120-minute limit.
- The 8-core CI run on this tree (about 54 min, beside the layouts) is over
  the 30-minute aim. `make test` sets its length, and within it the
  Verilator builds of the unit testbenches `tb_dir_pipe_tx` and
  `tb_dir_pipe_tx_small` with coverage, each on one core. Alone, the large
  one spent 1,975 s in Verilator's translation, 267 s compiling and 90 s
  running, because Verilator inlines the bench's lookup-checking tasks at
  each of about 150 call sites. A bench that runs each lookup in one process
  cut that translation to a few seconds with the same results, but it is
  not part of this tree. The same cost lies on the critical path of a 2-core
  run. The conflict arbiter proof took 1,161 s against the proofs' wall-clock
  limit of 1,800 s in the CI run of this tree beside the layouts.
