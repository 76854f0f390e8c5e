// ============================================================================
// bhn_tests_rate.svh : DMA port throughput tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
typedef enum int {
  RATE_READ_FULL,
  RATE_WRITE_FULL,
  RATE_WRITE_PARTIAL
} dma_rate_kind_e;

localparam int DMA_RATE_LINES = 256;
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
  bhn_dma_txn q        [$];
  longint     done     [$];
  longint     occupancy[longint];
  longint     mem_open [longint];
  longint     c0;
  longint     c1;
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
    line_t      l;
    bhn_dma_txn t;
    l = ln(n % SETS, tag_base + n / SETS);
    case (kind)
      RATE_READ_FULL:  t = env.dma.read(n % 8, dma_at(l));
      RATE_WRITE_FULL: t = env.dma.write(n % 8, dma_at(l));
      default: begin
        t = env.dma.write(n % 8, dma_at(l), 1, 5, DMA_INCR, 1'b0, STRB_RANDOM);
        if (t.wmask == '1) env.sb.error($sformatf("%s: %s selects every byte", name, t.text()));
      end
    endcase
    q.push_back(t);
  end

  // transactions open in each cycle
  while (!env.dma.idle() && !wd_fired && (env.sb.errors == 0)) begin
    @(posedge clk);
    occupancy[cycle] = env.dma.open;
    mem_open[cycle]  = env.mem.aw_q.size() + env.mem.b_q.size();
  end
  foreach (q[i]) dma_wait(q[i]);

  // every line answered OKAY, and memory read only for partial writes
  foreach (q[i]) begin
    dma_expect_resp(q[i], `BHN_AXI_OKAY, name);
    done.push_back(q[i].t_done);
    if ((kind == RATE_WRITE_FULL) && env.mem.ar_time.exists(q[i].line))
      env.sb.error($sformatf("%s: %s read memory", name, q[i].text()));
    if ((kind == RATE_WRITE_PARTIAL) && !env.mem.ar_time.exists(q[i].line))
      env.sb.error($sformatf("%s: %s did not read memory", name, q[i].text()));
  end
  if (env.sb.errors != 0) return;

  // steady window
  done.sort();
  c0       = done[DMA_RATE_WARMUP-1];
  c1       = done[DMA_RATE_LINES-1];
  lines    = DMA_RATE_LINES - DMA_RATE_WARMUP;
  rate     = real'(lines) / real'(c1 - c0);
  busy     = 0;
  mem_busy = 0;
  mem_most = 0;
  latency  = 0;
  foreach (occupancy[c]) begin
    if ((c <= c0) || (c > c1)) continue;
    busy += occupancy[c];
    mem_busy += mem_open[c];
    if (mem_open[c] > mem_most) mem_most = mem_open[c];
  end
  foreach (q[i]) latency += q[i].t_done - q[i].t_req;
  $display("RATE %s %0.4f lines/cycle (%0d lines in %0d cycles)", name, rate, lines, c1 - c0);
  $display(
      "RATE_DETAIL %s transactions open %0.2f of %0d, ready to response %0.1f cycles, memory writes awaiting B %0.1f (most %0d)",
      name, real'(busy) / real'(c1 - c0), DMA_ENTRIES, real'(latency) / real'(DMA_RATE_LINES),
      real'(mem_busy) / real'(c1 - c0), mem_most);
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

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_rate(string name);
  fork
  case (name)
    "dma_rate": t_dma_rate();
    default:    env.sb.error($sformatf("unknown test %s", name));
  endcase
  join
endtask
