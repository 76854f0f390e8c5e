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
