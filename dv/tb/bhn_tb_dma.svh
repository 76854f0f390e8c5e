// ============================================================================
// bhn_tb_dma.svh : AXI4 DMA master model and its checks
// ============================================================================

// Lint follows class members only inside their own class, so members
// set or read through handles are reported as unused or undriven, and so are
// the flit fields a function leaves alone. Constructor arguments take the
// names of the members they set. Class files are named for the testbench.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */

localparam logic [1:0] DMA_FIXED = 2'b00;
localparam logic [1:0] DMA_INCR  = 2'b01;
localparam logic [1:0] DMA_WRAP  = 2'b10;

// Strobes of a write beat
typedef enum int {
  STRB_ALL,
  STRB_RANDOM,
  STRB_NONE
} dma_strb_e;

// ============================================================================
// One DMA transaction
// ============================================================================
class bhn_dma_txn;
  int                 num;
  bit                 write;
  int                 id;
  logic       [ 47:0] addr;
  int                 len;
  int                 size;
  logic       [  1:0] burst;
  bit                 lock;
  line_t              line;

  // write beats, and the line bytes they select
  logic       [255:0] wdata     [$];
  logic       [ 31:0] wstrb     [$];
  line_data_t         wline;
  logic       [ 63:0] wmask;

  // expected answer, and a failing memory read that allows SLVERR
  logic       [  1:0] exp_resp;
  bit                 mem_err;

  // progress
  bit                 addr_done;
  int                 w_sent;
  bit                 requested;
  bit                 done;
  bit                 applied;
  longint             t_req          = -1;
  longint             t_done         = -1;

  // results
  logic       [  1:0] resp;
  logic       [255:0] rdata     [$];
  logic       [  1:0] rresp     [$];

  // Place among the DMA writes of the line. A write keeps its own number,
  // and a read the writes it follows (n_hi above n_lo when a write of the
  // line became ready in the read's address cycle).
  int                 wr_num         = -1;
  int                 n_lo;
  int                 n_hi;
  longint             t_first_r      = -1;

  // reference model view at the request
  bhn_tx_rec          holders   [$];
  bhn_tx_iv           iv;

  // Byte address of beat k inside the line
  function int beat_addr(int k);
    int first;
    int step;
    first = int'(addr[5:0]);
    step  = 1 << size;
    if ((k == 0) || (burst == DMA_FIXED)) return first;
    return ((first / step) * step + k * step) % 64;
  endfunction

  function bit bad();
    return exp_resp != `BHN_AXI_OKAY;
  endfunction

  function string text();
    return $sformatf("DMA %0d %s id %0d addr %h len %0d size %0d burst %0d lock %0d", num,
                     write ? "write" : "read", id, addr, len, size, burst, lock);
  endfunction
endclass

// Transaction that a DMA access found live on its line and that must not commit
typedef struct {
  bhn_tx_rec rec;
  line_t     line;
  longint    t;
  int        num;
} dma_loser_t;

// ============================================================================
// AXI4 master
// ============================================================================
class bhn_dma;
  bhn_cfg     cfg;
  bhn_rng     rng;
  bhn_sb      sb;
  bhn_axi_mem mem;
  longint     now;
  longint     last_move;

  // An Abort of cause DMA may reach its core this long after the access ends
  localparam longint DMA_ABORT_SLACK = 2000;

  // knobs, in percent of cycles
  int                 ar_gap;
  int                 aw_gap;
  int                 w_gap;
  int                 r_bp;
  int                 b_bp;
  int                 max_out                = 16;
  bit                 w_early;

  // queued, and outstanding by direction and ID
  bhn_dma_txn         ar_q          [$];
  bhn_dma_txn         aw_q          [$];
  bhn_dma_txn         w_q           [$];
  bhn_dma_txn         rd_out[int]       [$];
  bhn_dma_txn         wr_out[int]       [$];
  bhn_dma_txn         all           [$];
  int                 open;
  int                 next_num;

  // cycle of the first AWREADY or ARREADY after reset, the fewest cycles
  // initialization can take, and the transactions the port may hold
  longint             t_first_ready          = -1;
  longint             t_out_of_reset         = -1;
  int                 init_min;
  int                 entries;

  // results
  int                 reads_done;
  int                 writes_done;
  int                 errors_seen;
  int                 mem_err_seen;
  int                 excl_seen;
  int                 applied_seen;
  int                 reads_checked;
  int                 open_most;
  dma_loser_t         losers        [$];

  // reads whose address was taken in this cycle
  bhn_dma_txn         addressed     [$];

  // values driven on the next cycle
  bit                 o_arvalid;
  bit                 o_awvalid;
  bit                 o_wvalid;
  bit                 o_rready;
  bit                 o_bready;
  bhn_dma_txn         o_ar;
  bhn_dma_txn         o_aw;
  logic       [255:0] o_wdata;
  logic       [ 31:0] o_wstrb;
  bit                 o_wlast;

  // payload seen at the last edge, for the hold checks
  bit                 p_rvalid;
  bit                 p_rready;
  logic       [  7:0] p_rid;
  logic       [255:0] p_rdata;
  logic       [  1:0] p_rresp;
  bit                 p_rlast;
  bit                 p_bvalid;
  bit                 p_bready;
  logic       [  7:0] p_bid;
  logic       [  1:0] p_bresp;

  function new(bhn_cfg cfg, bhn_sb sb, bhn_axi_mem mem, bit [63:0] seed);
    this.cfg = cfg;
    this.sb  = sb;
    this.mem = mem;
    rng      = new(seed ^ 64'hD3A5_0C1E_77B2_4F01);
  endfunction

  // Transfers in flight are lost with the slice
  function void reset();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    rd_out.delete();
    wr_out.delete();
    addressed.delete();
    foreach (all[i]) if (!all[i].done && (all[i].iv != null)) all[i].iv.t1 = now;
    all.delete();
    open           = 0;
    o_arvalid      = 1'b0;
    o_awvalid      = 1'b0;
    o_wvalid       = 1'b0;
    o_rready       = 1'b0;
    o_bready       = 1'b0;
    o_ar           = null;
    o_aw           = null;
    o_wdata        = '0;
    o_wstrb        = '0;
    o_wlast        = 1'b0;
    p_rvalid       = 1'b0;
    p_bvalid       = 1'b0;
    t_first_ready  = -1;
    t_out_of_reset = -1;
  endfunction

  function bit idle();
    return (ar_q.size() == 0) && (aw_q.size() == 0) && (w_q.size() == 0) && (open == 0);
  endfunction

  // ==========================================================================
  // Transactions from the tests
  // ==========================================================================
  function logic [1:0] expected_resp(logic [47:0] addr, int len, int size, logic [1:0] burst);
    int start;
    if (addr[8:6] != 3'(cfg.slice_id)) return `BHN_AXI_DECERR;
    if ((size > 5) || (burst == DMA_WRAP) || (burst == 2'b11)) return `BHN_AXI_SLVERR;
    if ((burst == DMA_FIXED) && (len > 0)) return `BHN_AXI_SLVERR;
    start = (int'(addr[5:0]) >> size) << size;
    if ((burst == DMA_INCR) && (start + ((len + 1) << size) > 64)) return `BHN_AXI_SLVERR;
    return `BHN_AXI_OKAY;
  endfunction

  function bhn_dma_txn make(bit write, int id, logic [47:0] addr, int len, int size,
                            logic [1:0] burst, bit lock);
    bhn_dma_txn txn;
    txn          = new;
    txn.num      = next_num++;
    txn.write    = write;
    txn.id       = id;
    txn.addr     = addr;
    txn.len      = len;
    txn.size     = size;
    txn.burst    = burst;
    txn.lock     = lock;
    txn.line     = addr[47:6];
    txn.exp_resp = expected_resp(addr, len, size, burst);
    txn.wline    = '0;
    txn.wmask    = '0;
    all.push_back(txn);
    return txn;
  endfunction

  function bhn_dma_txn read(int id, logic [47:0] addr, int len = 1, int size = 5,
                            logic [1:0] burst = DMA_INCR, bit lock = 1'b0);
    bhn_dma_txn txn;
    txn = make(1'b0, id, addr, len, size, burst, lock);
    ar_q.push_back(txn);
    return txn;
  endfunction

  // Write beats carry random data on the byte lanes of their address
  function bhn_dma_txn write(int id, logic [47:0] addr, int len = 1, int size = 5,
                             logic [1:0] burst = DMA_INCR, bit lock = 1'b0,
                             dma_strb_e strb = STRB_ALL);
    bhn_dma_txn txn;
    txn = make(1'b1, id, addr, len, size, burst, lock);
    for (int k = 0; k <= len; k++) begin
      logic [255:0] data;
      logic [ 31:0] lanes;
      int           byte_addr;
      int           size_limit;
      int           low;
      int           high;
      for (int w = 0; w < 8; w++) data[w*32+:32] = rng.next();
      byte_addr  = txn.beat_addr(k);
      size_limit = (size > 5) ? 5 : size;
      low        = byte_addr % 32;
      high       = ((byte_addr >> size_limit) << size_limit) % 32 + (1 << size_limit) - 1;
      lanes      = '0;
      for (int j = low; j <= high; j++) lanes[j] = 1'b1;
      case (strb)
        STRB_ALL:    txn.wstrb.push_back(lanes);
        STRB_RANDOM: txn.wstrb.push_back(lanes & rng.next());
        default:     txn.wstrb.push_back('0);
      endcase
      txn.wdata.push_back(data);
      for (int j = 0; j < 32; j++) begin
        if (txn.wstrb[k][j]) begin
          txn.wline[((byte_addr/32)*32+j)*8+:8] = data[j*8+:8];
          txn.wmask[(byte_addr/32)*32+j]        = 1'b1;
        end
      end
    end
    aw_q.push_back(txn);
    w_q.push_back(txn);
    return txn;
  endfunction

  // Random legal access within line l, or one of the error kinds
  function bhn_dma_txn random_access(line_t line, int id, int write_pct, int err_pct,
                                     int lock_pct = 0);
    int          size;
    int          offset;
    int          start;
    int          len;
    logic [ 1:0] burst;
    logic [47:0] addr;
    bit          is_write;
    bit          lock;
    size     = rng.pct(40) ? 5 : rng.range(6);
    offset   = rng.range(64);
    start    = (offset >> size) << size;
    burst    = rng.pct(15) ? DMA_FIXED : DMA_INCR;
    len      = (burst == DMA_FIXED) ? 0 : rng.range((64 - start) / (1 << size));
    addr     = {line, 6'(offset)};
    is_write = rng.pct(write_pct);
    lock     = rng.pct(lock_pct);
    if (rng.pct(err_pct)) begin
      case (rng.range(6))
        0: addr[8:6] = addr[8:6] ^ 3'(1 + rng.range(7));
        1: begin
          size    = 5;
          burst   = DMA_INCR;
          addr[5] = 1'b1;
          len     = 1;
        end
        2: burst = DMA_WRAP;
        3: begin
          burst = DMA_FIXED;
          len   = 1 + rng.range(3);
        end
        4: burst = 2'b11;
        default: size = 6 + rng.range(2);
      endcase
    end
    if (is_write)
      return write(id, addr, len, size, burst, lock, rng.pct(50) ? STRB_ALL : STRB_RANDOM);
    return read(id, addr, len, size, burst, lock);
  endfunction

  // A line written by the bytes of one value where the write selects them
  function line_data_t merge(line_data_t value, bhn_dma_txn txn);
    return sb.merge_bytes(value, txn.wline, txn.wmask);
  endfunction

  // ==========================================================================
  // Request and response
  // ==========================================================================
  function void requested(bhn_dma_txn txn);
    txn.requested = 1'b1;
    txn.t_req     = now;
    sb.trace(txn.line, $sformatf("%s requested", txn.text()));
    if (txn.bad()) return;
    txn.mem_err = mem.rd_err.exists(txn.line) && (!txn.write || (txn.wmask != '1));
    if (txn.lock && txn.write) return;
    txn.iv = sb.tx.open_iv(-1, txn.line, 1'b0, txn.write, null);

    // order among the DMA writes of the line, which joins the model first
    if (!txn.write) begin
      bhn_world candidates[$];
      sb.worlds_of(txn.line, candidates);
      txn.n_lo = sb.dma_count(txn.line);
      txn.n_hi = txn.n_lo;
      addressed.push_back(txn);
    end else if (!txn.mem_err && !sb.no_check.exists(txn.line)) begin
      txn.wr_num = sb.dma_write_ready(txn.line, txn.wline, txn.wmask);
    end

    // live holders the access conflicts with
    foreach (sb.tx.set_write[c]) begin
      if (!sb.tx.live_uncommitted(c) || !sb.tx.set_write[c].exists(txn.line)) continue;
      if (!txn.write && !sb.tx.set_write[c][txn.line]) continue;
      txn.holders.push_back(sb.tx.cur[c]);
    end
  endfunction

  function void finish(bhn_dma_txn txn);
    txn.done   = 1'b1;
    txn.t_done = now;
    sb.trace(txn.line, $sformatf("%s answered %0d", txn.text(), txn.resp));
    open--;
    if (txn.iv != null) txn.iv.t1 = now;
    if (txn.write) writes_done++;
    else reads_done++;
    if (txn.bad()) errors_seen++;
    if (txn.lock) excl_seen++;
    check_resp(txn);

    // a holder that stayed live from the request to the response met the
    // access at its lookup
    foreach (txn.holders[i]) begin
      bhn_tx_rec  holder;
      dma_loser_t loser;
      holder = txn.holders[i];
      if (!sb.tx.cur.exists(holder.core) || (sb.tx.cur[holder.core] != holder) ||
          !sb.tx.live_uncommitted(holder.core))
        continue;
      loser.rec  = holder;
      loser.line = txn.line;
      loser.t    = now;
      loser.num  = txn.num;
      losers.push_back(loser);
    end
  endfunction

  function void check_resp(bhn_dma_txn txn);
    logic [1:0] want;
    want = txn.exp_resp;
    if (txn.mem_err && (txn.resp == `BHN_AXI_SLVERR)) mem_err_seen++;
    else if (txn.resp != want)
      sb.error($sformatf("%s answered %0d, expected %0d", txn.text(), txn.resp, want));
    if (txn.mem_err && (txn.resp != `BHN_AXI_SLVERR))
      sb.error($sformatf("%s: its memory read failed, answered %0d", txn.text(), txn.resp));

    // a write has taken effect by its B
    if (txn.write) begin
      if ((txn.wr_num < 0) || (txn.resp != `BHN_AXI_OKAY)) return;
      if (!sb.dma_write_done(txn.line, txn.wr_num))
        sb.error($sformatf("%s: no line value of the model holds it at its B", txn.text()));
      txn.applied = 1'b1;
      applied_seen++;
      return;
    end

    // read data, zero for an error and one version of the line otherwise
    if (txn.bad() || (txn.mem_err && (txn.resp == `BHN_AXI_SLVERR))) begin
      foreach (txn.rdata[k])
        if (txn.rdata[k] !== '0)
          sb.error($sformatf("%s: error beat %0d carries data", txn.text(), k));
      return;
    end
    if (txn.mem_err || sb.no_check.exists(txn.line)) return;
    begin
      int         halves[$];
      line_data_t newest;
      foreach (txn.rdata[k]) halves.push_back(txn.beat_addr(k) / 32);
      reads_checked++;
      if (!sb.dma_read_ok(txn.line, txn.n_lo, txn.n_hi, txn.t_req, txn.t_first_r, txn.rdata,
                          halves)) begin
        newest = sb.gold(txn.line);
        sb.error($sformatf(
            "%s: data %h.. is no value the line held between AR (cycle %0d) and R (cycle %0d) after %0d DMA writes (golden now %h..)",
            txn.text(), txn.rdata[0][63:0], txn.t_req, txn.t_first_r, txn.n_lo,
            newest[halves[0]*256+:64]));
      end
    end
  endfunction

  // ==========================================================================
  // Per-cycle work, with the slave outputs sampled at this edge
  // ==========================================================================
  function void tick(longint cycle, bit arready, bit awready, bit wready, bit rvalid,
                     logic [7:0] rid, logic [255:0] rdata, logic [1:0] rresp, bit rlast,
                     bit bvalid, logic [7:0] bid, logic [1:0] bresp);
    now = cycle;
    if (t_out_of_reset < 0) t_out_of_reset = now;
    if ((arready || awready) && (t_first_ready < 0)) begin
      t_first_ready = now;
      if (now - t_out_of_reset < longint'(init_min))
        sb.error($sformatf(
            "AWREADY or ARREADY %0d cycles after reset, initialization takes at least %0d",
            now - t_out_of_reset, init_min));
    end
    hold_checks(rvalid, rid, rdata, rresp, rlast, bvalid, bid, bresp);

    // address and data handshakes
    if (o_arvalid && arready) begin
      bhn_dma_txn txn;
      txn           = ar_q.pop_front();
      txn.addr_done = 1'b1;
      rd_out[txn.id].push_back(txn);
      open++;
      requested(txn);
      last_move = now;
    end
    if (o_awvalid && awready) begin
      bhn_dma_txn txn;
      txn           = aw_q.pop_front();
      txn.addr_done = 1'b1;
      wr_out[txn.id].push_back(txn);
      open++;
      if (txn.w_sent > txn.len) requested(txn);
      last_move = now;
    end
    if (o_wvalid && wready) begin
      bhn_dma_txn txn;
      txn = w_q[0];
      txn.w_sent++;
      if (txn.w_sent > txn.len) begin
        void'(w_q.pop_front());
        if (txn.addr_done) requested(txn);
      end
      last_move = now;
    end

    // a write of the line that became ready in a read's address cycle may
    // go either side of it
    foreach (addressed[i]) addressed[i].n_hi = sb.dma_count(addressed[i].line);
    addressed.delete();

    // responses
    if (rvalid && o_rready) take_r(rid, rdata, rresp, rlast);
    if (bvalid && o_bready) take_b(bid, bresp);
    if (open > open_most) open_most = open;
    if (open > entries)
      sb.error($sformatf("%0d DMA transactions accepted and not answered, the port holds %0d",
                         open, entries));

    // loser marking of core requests on open lines
    foreach (all[i]) begin
      bhn_req q[$];
      if (all[i].done || !all[i].addr_done || all[i].bad() || !sb.active.exists(all[i].line))
        continue;
      q = sb.active[all[i].line];
      foreach (q[k]) q[k].contended = 1'b1;
    end
    if (open > 0) sb.dma_until = now + DMA_ABORT_SLACK;
    sb.held_floor = now;
    foreach (all[i])
      if (!all[i].write && all[i].addr_done && !all[i].done && (all[i].t_req < sb.held_floor))
        sb.held_floor = all[i].t_req;
    prune();

    // next values, held until taken
    if (!o_arvalid || arready) begin
      o_arvalid = (ar_q.size() > 0) && (open < max_out) && !rng.pct(ar_gap);
      o_ar      = o_arvalid ? ar_q[0] : null;
    end
    if (!o_awvalid || awready) begin
      o_awvalid = (aw_q.size() > 0) && (open < max_out) && !rng.pct(aw_gap);
      o_aw      = o_awvalid ? aw_q[0] : null;
    end
    if (!o_wvalid || wready) begin
      o_wvalid = (w_q.size() > 0) &&
                 (w_early || w_q[0].addr_done || (o_awvalid && (o_aw == w_q[0]))) &&
                 !rng.pct(w_gap);
      if (o_wvalid) begin
        o_wdata = w_q[0].wdata[w_q[0].w_sent];
        o_wstrb = w_q[0].wstrb[w_q[0].w_sent];
        o_wlast = (w_q[0].w_sent == w_q[0].len);
      end
    end
    o_rready = !rng.pct(r_bp);
    o_bready = !rng.pct(b_bp);
  endfunction

  // Finished transactions leave the list once nothing refers to them
  function void prune();
    while ((all.size() > 0) && all[0].done) void'(all.pop_front());
  endfunction

  // BVALID and RVALID stay up with a stable payload until taken
  function void hold_checks(bit rvalid, logic [7:0] rid, logic [255:0] rdata, logic [1:0] rresp,
                            bit rlast, bit bvalid, logic [7:0] bid, logic [1:0] bresp);
    if (p_rvalid && !p_rready && (!rvalid || (rid !== p_rid) || (rdata !== p_rdata) ||
                                  (rresp !== p_rresp) || (rlast !== p_rlast)))
      sb.error($sformatf("DMA R beat of ID %0d dropped or changed before it was taken", p_rid));
    if (p_bvalid && !p_bready && (!bvalid || (bid !== p_bid) || (bresp !== p_bresp)))
      sb.error($sformatf("DMA B of ID %0d dropped or changed before it was taken", p_bid));
    p_rready = o_rready;
    p_bready = o_bready;
    p_rvalid = rvalid;
    p_rid    = rid;
    p_rdata  = rdata;
    p_rresp  = rresp;
    p_rlast  = rlast;
    p_bvalid = bvalid;
    p_bid    = bid;
    p_bresp  = bresp;
  endfunction

  function void take_r(logic [7:0] rid, logic [255:0] rdata, logic [1:0] rresp, bit rlast);
    bhn_dma_txn txn;
    int         k;
    last_move = now;
    if (!rd_out.exists(int'(rid)) || (rd_out[int'(rid)].size() == 0)) begin
      sb.error($sformatf("DMA R beat with ID %0d, no read of that ID is outstanding", rid));
      return;
    end
    txn = rd_out[int'(rid)][0];
    k   = txn.rdata.size();
    if (k == 0) txn.t_first_r = now;
    txn.rdata.push_back(rdata);
    txn.rresp.push_back(rresp);
    if (k == 0) txn.resp = rresp;
    else if (rresp != txn.resp)
      sb.error($sformatf("%s: beat %0d answered %0d after %0d", txn.text(), k, rresp, txn.resp));
    if (rlast != (k == txn.len))
      sb.error($sformatf("%s: RLAST %0d on beat %0d", txn.text(), rlast, k));
    if (k == txn.len) begin
      void'(rd_out[int'(rid)].pop_front());
      finish(txn);
    end
  endfunction

  function void take_b(logic [7:0] bid, logic [1:0] bresp);
    bhn_dma_txn txn;
    last_move = now;
    if (!wr_out.exists(int'(bid)) || (wr_out[int'(bid)].size() == 0)) begin
      sb.error($sformatf("DMA B with ID %0d, no write of that ID is outstanding", bid));
      return;
    end
    txn = wr_out[int'(bid)][0];
    if (txn.w_sent <= txn.len) begin
      sb.error($sformatf("%s: B before its last W beat", txn.text()));
      return;
    end
    void'(wr_out[int'(bid)].pop_front());
    txn.resp = bresp;
    finish(txn);
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================
  function void final_checks();
    sb.note($sformatf(
        "DMA reads checked %0d, writes taken at B %0d, most candidate values of one line %0d",
        reads_checked, applied_seen, sb.worlds_most));
    foreach (losers[i]) begin
      dma_loser_t loser;
      loser = losers[i];
      if (loser.rec.commit_status == int'(`BHN_ST_OK))
        sb.error($sformatf("core %0d ts %h committed, although DMA %0d met it live on line %h",
                           loser.rec.core, loser.rec.ts, loser.num, loser.line));
    end
    if (!idle()) sb.error($sformatf("DMA master still has %0d transactions open", open));
  endfunction
endclass
