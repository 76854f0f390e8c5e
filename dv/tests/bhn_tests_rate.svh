// ============================================================================
// bhn_tests_rate.svh : DMA port and fill throughput tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
typedef enum int {
  RATE_READ_FULL,
  RATE_WRITE_FULL,
  RATE_WRITE_PARTIAL
} dma_rate_kind_e;

localparam int DMA_RATE_LINES  = 256;
localparam int DMA_RATE_WARMUP = DMA_RATE_LINES / 4;

function automatic string dma_rate_name(dma_rate_kind_e kind);
  case (kind)
    RATE_READ_FULL:  return "dma_read_full";
    RATE_WRITE_FULL: return "dma_write_full";
    default:         return "dma_write_partial";
  endcase
endfunction

// One stream of full-line transactions to lines no core holds, queued at once
// so the port is offered a new transaction whenever it has a free entry. The
// window opens at the response that ends the warm-up and closes at the last
// response, and the lines answered inside it give the rate. The warm-up is a
// quarter of the stream, so memory writes awaiting B reach their steady count
// before the window opens.
task automatic dma_rate_phase(dma_rate_kind_e kind, int tag_base);
  bhn_dma_txn txns     [$];
  longint     done     [$];
  longint     occupancy[longint];
  longint     mem_open [longint];
  longint     window_start;
  longint     window_end;
  longint     busy;
  longint     mem_busy;
  longint     mem_most;
  longint     latency;
  int         lines;
  real        rate;
  string      name;
  name = dma_rate_name(kind);

  // stimulus
  for (int n = 0; n < DMA_RATE_LINES; n++) begin
    line_t      line;
    bhn_dma_txn txn;
    line = ln(n % SETS, tag_base + n / SETS);
    case (kind)
      RATE_READ_FULL:  txn = env.dma.read(n % 8, dma_at(line));
      RATE_WRITE_FULL: txn = env.dma.write(n % 8, dma_at(line));
      default: begin
        txn = env.dma.write(n % 8, dma_at(line), 1, 5, DMA_INCR, 1'b0, STRB_RANDOM);
        if (txn.wmask == '1)
          env.sb.error($sformatf("%s: %s selects every byte", name, txn.text()));
      end
    endcase
    txns.push_back(txn);
  end

  // transactions open in each cycle
  while (!env.dma.idle() && !wd_fired && (env.sb.errors == 0)) begin
    @(posedge clk);
    occupancy[cycle] = env.dma.open;
    mem_open[cycle]  = env.mem.aw_q.size() + env.mem.b_q.size();
  end
  foreach (txns[i]) dma_wait(txns[i]);

  // answers and memory reads
  foreach (txns[i]) begin
    dma_expect_resp(txns[i], `BHN_AXI_OKAY, name);
    done.push_back(txns[i].t_done);
    if ((kind == RATE_WRITE_FULL) && env.mem.ar_time.exists(txns[i].line))
      env.sb.error($sformatf("%s: %s read memory", name, txns[i].text()));
    if ((kind == RATE_WRITE_PARTIAL) && !env.mem.ar_time.exists(txns[i].line))
      env.sb.error($sformatf("%s: %s did not read memory", name, txns[i].text()));
  end
  if (env.sb.errors != 0) return;

  // steady window
  done.sort();
  window_start = done[DMA_RATE_WARMUP-1];
  window_end   = done[DMA_RATE_LINES-1];
  lines        = DMA_RATE_LINES - DMA_RATE_WARMUP;
  rate         = real'(lines) / real'(window_end - window_start);
  busy         = 0;
  mem_busy     = 0;
  mem_most     = 0;
  latency      = 0;
  foreach (occupancy[c]) begin
    if ((c <= window_start) || (c > window_end)) continue;
    busy     += occupancy[c];
    mem_busy += mem_open[c];
    if (mem_open[c] > mem_most) mem_most = mem_open[c];
  end
  foreach (txns[i]) latency += txns[i].t_done - txns[i].t_req;

  // report
  $display("RATE %s %0.4f lines/cycle (%0d lines in %0d cycles)", name, rate, lines,
           window_end - window_start);
  $display(
      "RATE_DETAIL %s transactions open %0.2f of %0d, ready to response %0.1f cycles, memory writes awaiting B %0.1f (most %0d)",
      name, real'(busy) / real'(window_end - window_start), DMA_ENTRIES,
      real'(latency) / real'(DMA_RATE_LINES), real'(mem_busy) / real'(window_end - window_start),
      mem_most);
  wait_idle();
endtask

// ============================================================================
// Tests
// ============================================================================
// Full-line reads, full-line writes and partial writes, each in a stream that
// keeps the port full, with R and B always ready. The proof build has two
// entries in front of two write-back lines and two write ordering entries, so
// its rates show those limits and are not figures of a shipped build.
task automatic t_dma_rate();
  start();
  dma_knobs(0);
  dma_rate_phase(RATE_READ_FULL, 10000);
  dma_rate_phase(RATE_WRITE_FULL, 20000);
  dma_rate_phase(RATE_WRITE_PARTIAL, 30000);
  dma_finish();
endtask

localparam int RATE_PATROL_SPAN = 64 * 32;

// Line fills under patrol scrub at its shortest period (Bayburt-HN Design
// Review, row 47). PATROL is written 1, which counts as 64, and the traffic,
// window and targets are those of fill_rate (Bayburt-HN Interface
// Specification, section 16), so patrol visits may not starve the requests.
task automatic t_fill_rate_patrol();
  int            per_core;
  int            total;
  longint        window_start;
  longint        window_end;
  int            fills_start;
  int            fills_end;
  logic   [31:0] lookups_start;
  logic   [31:0] lookups_end;
  logic   [31:0] patrol;
  real           rate;
  real           lookups;
  real           target;
  string         build_name;
  start();
  apb_write(ECM_REG_PATROL, 32'd1);
  apb_read(ECM_REG_PATROL, patrol);
  if (patrol[15:0] != 16'd1) env.sb.error($sformatf("PATROL reads %h after a write of 1", patrol));
  cfg.max_reads = 2;
  cfg.capacity  = 2;
  per_core      = (BUILD == 0) ? 40 : 80;
  target        = (BUILD == 0) ? 0.45 : 0.17;
  build_name    = (BUILD == 0) ? "large" : (BUILD == 1) ? "small" : "proof";
  total         = per_core * NUM_CORES;
  for (int k = 0; k < per_core; k++)
    for (int c = 0; c < NUM_CORES; c++) begin
      int i;
      i = k * NUM_CORES + c;
      op(c, OP_LOAD, ln(i % SETS, 1000 + i / SETS));
    end

  // window from a fifth to four fifths of the fills
  while (env.sb.fills < total / 5 && !wd_fired) @(posedge clk);
  apb_read(REG_CNT_LOOKUPS, lookups_start);
  window_start = cycle;
  fills_start  = env.sb.fills;
  while (env.sb.fills < total * 4 / 5 && !wd_fired) @(posedge clk);
  apb_read(REG_CNT_LOOKUPS, lookups_end);
  window_end = cycle;
  fills_end  = env.sb.fills;
  rate       = real'(fills_end - fills_start) / real'(window_end - window_start);
  lookups    = real'(lookups_end - lookups_start) / real'(window_end - window_start);

  $display("fill_rate build %s reads 2 patrol 1: %0.4f fills/cycle", build_name, rate);
  $display("fill_rate lookups/cycle %0.3f, window %0d cycles, target %0.2f", lookups,
           window_end - window_start, target);
  $display("fill_rate mean read latency %0.1f cycles, %0d RetryAck in %0d fills",
           real'(env.sb.fill_latency) / real'(env.sb.fills), env.sb.retries, env.sb.fills);
  if (window_end - window_start < 2000)
    env.sb.error(
        $sformatf("fill window spans %0d cycles, fewer than 2,000", window_end - window_start));
  if (rate < target) env.sb.error($sformatf("fill rate %0.3f below %0.2f", rate, target));
  wait_idle();

  // Alone in an idle slice, patrol visits are the only lookups, one per 64
  // cycles plus the few cycles a visit takes.
  apb_read(REG_CNT_LOOKUPS, lookups_start);
  wait_cycles(RATE_PATROL_SPAN);
  apb_read(REG_CNT_LOOKUPS, lookups_end);
  $display("fill_rate_patrol %0d lookups in %0d idle cycles", lookups_end - lookups_start,
           RATE_PATROL_SPAN);
  if ((lookups_end - lookups_start < RATE_PATROL_SPAN / 72) ||
      (lookups_end - lookups_start > RATE_PATROL_SPAN / 64 + 1))
    env.sb.error($sformatf("%0d lookups in %0d idle cycles with PATROL at 1, expected one per 64",
                           lookups_end - lookups_start, RATE_PATROL_SPAN));
  apb_write(ECM_REG_PATROL, 32'd0);
  finish_common();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_rate(string name);
  fork
  case (name)
    "dma_rate":         t_dma_rate();
    "fill_rate_patrol": t_fill_rate_patrol();
    default:            run_test_ecc_maint(name);
  endcase
  join
endtask
