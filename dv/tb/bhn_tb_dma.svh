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
localparam logic [1:0] DMA_INCR = 2'b01;
localparam logic [1:0] DMA_WRAP = 2'b10;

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

  // expected answer: port error, or SLVERR allowed by a failing memory read
  logic       [  1:0] exp_resp;
  bit                 mem_err;

  // progress
  bit                 addr_done;
  int                 w_sent;
  bit                 requested;
  bit                 done;
  bit                 applied;
  longint             t_queue;
  longint             t_req          = -1;
  longint             t_done         = -1;

  // results
  logic       [  1:0] resp;
  logic       [255:0] rdata     [$];
  logic       [  1:0] rresp     [$];

  // place among the DMA writes of the line: the write's own number, or the
  // writes a read follows (n_hi above n_lo when a write of the line became
  // ready in the read's address cycle)
  int                 wr_num         = -1;
  int                 n_lo;
  int                 n_hi;
  longint             t_first_r      = -1;

  // reference model view at the request
  bhn_tx_rec          holders   [$];
  bhn_tx_iv           iv;

  // Byte address of beat k inside the line
  function int beat_addr(int k);
    int a;
    int step;
    a    = int'(addr[5:0]);
    step = 1 << size;
    if ((k == 0) || (burst == DMA_FIXED)) return a;
    return ((a / step) * step + k * step) % 64;
  endfunction

  function bit bad();
    return exp_resp != `BHN_AXI_OKAY;
  endfunction

  function string text();
    return $sformatf(
        "DMA %0d %s id %0d addr %h len %0d size %0d burst %0d lock %0d",
        num,
        write ? "write" : "read",
        id,
        addr,
        len,
        size,
        burst,
        lock
    );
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

  // queues: not yet sent, and outstanding per direction and ID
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
  function logic [1:0] expected_resp(logic [47:0] a, int len, int size, logic [1:0] burst);
    int start;
    if (a[8:6] != 3'(cfg.slice_id)) return `BHN_AXI_DECERR;
    if ((size > 5) || (burst == DMA_WRAP) || (burst == 2'b11)) return `BHN_AXI_SLVERR;
    if ((burst == DMA_FIXED) && (len > 0)) return `BHN_AXI_SLVERR;
    start = (int'(a[5:0]) >> size) << size;
    if ((burst == DMA_INCR) && (start + ((len + 1) << size) > 64)) return `BHN_AXI_SLVERR;
    return `BHN_AXI_OKAY;
  endfunction

  function bhn_dma_txn make(bit write, int id, logic [47:0] a, int len, int size, logic [1:0] burst,
                            bit lock);
    bhn_dma_txn t;
    t          = new;
    t.num      = next_num++;
    t.write    = write;
    t.id       = id;
    t.addr     = a;
    t.len      = len;
    t.size     = size;
    t.burst    = burst;
    t.lock     = lock;
    t.line     = a[47:6];
    t.exp_resp = expected_resp(a, len, size, burst);
    t.t_queue  = now;
    t.wline    = '0;
    t.wmask    = '0;
    all.push_back(t);
    return t;
  endfunction

  function bhn_dma_txn read(int id, logic [47:0] a, int len = 1, int size = 5,
                            logic [1:0] burst = DMA_INCR, bit lock = 1'b0);
    bhn_dma_txn t;
    t = make(1'b0, id, a, len, size, burst, lock);
    ar_q.push_back(t);
    return t;
  endfunction

  // Write beats carry random data on the byte lanes of their address
  function bhn_dma_txn write(int id, logic [47:0] a, int len = 1, int size = 5,
                             logic [1:0] burst = DMA_INCR, bit lock = 1'b0,
                             dma_strb_e strb = STRB_ALL);
    bhn_dma_txn t;
    t = make(1'b1, id, a, len, size, burst, lock);
    for (int k = 0; k <= len; k++) begin
      logic [255:0] d;
      logic [ 31:0] lanes;
      int           ba;
      int           sz;
      int           lo;
      int           hi;
      for (int w = 0; w < 8; w++) d[w*32+:32] = rng.next();
      ba    = t.beat_addr(k);
      sz    = (size > 5) ? 5 : size;
      lo    = ba % 32;
      hi    = ((ba >> sz) << sz) % 32 + (1 << sz) - 1;
      lanes = '0;
      for (int j = lo; j <= hi; j++) lanes[j] = 1'b1;
      case (strb)
        STRB_ALL:    t.wstrb.push_back(lanes);
        STRB_RANDOM: t.wstrb.push_back(lanes & rng.next());
        default:     t.wstrb.push_back('0);
      endcase
      t.wdata.push_back(d);
      for (int j = 0; j < 32; j++) begin
        if (t.wstrb[k][j]) begin
          t.wline[((ba/32)*32+j)*8+:8] = d[j*8+:8];
          t.wmask[(ba/32)*32+j]        = 1'b1;
        end
      end
    end
    aw_q.push_back(t);
    w_q.push_back(t);
    return t;
  endfunction

  // Random legal access within line l, or one of the error kinds
  function bhn_dma_txn random_access(line_t l, int id, int write_pct, int err_pct,
                                     int lock_pct = 0);
    int          size;
    int          off;
    int          start;
    int          len;
    logic [ 1:0] burst;
    logic [47:0] a;
    bit          wr;
    bit          lock;
    size  = rng.pct(40) ? 5 : rng.range(6);
    off   = rng.range(64);
    start = (off >> size) << size;
    burst = rng.pct(15) ? DMA_FIXED : DMA_INCR;
    len   = (burst == DMA_FIXED) ? 0 : rng.range((64 - start) / (1 << size));
    a     = {l, 6'(off)};
    wr    = rng.pct(write_pct);
    lock  = rng.pct(lock_pct);
    if (rng.pct(err_pct)) begin
      case (rng.range(
          6
      ))
        0: a[8:6] = a[8:6] ^ 3'(1 + rng.range(7));
        1: begin
          size  = 5;
          burst = DMA_INCR;
          a[5]  = 1'b1;
          len   = 1;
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
    if (wr) return write(id, a, len, size, burst, lock, rng.pct(50) ? STRB_ALL : STRB_RANDOM);
    return read(id, a, len, size, burst, lock);
  endfunction

  // A line written by the bytes of one value where the write selects them
  function line_data_t merge(line_data_t v, bhn_dma_txn t);
    line_data_t m;
    m = v;
    for (int b = 0; b < 64; b++) if (t.wmask[b]) m[b*8+:8] = t.wline[b*8+:8];
    return m;
  endfunction

  // ==========================================================================
  // Request and response
  // ==========================================================================
  function void requested(bhn_dma_txn t);
    t.requested = 1'b1;
    t.t_req     = now;
    sb.trace(t.line, $sformatf("%s requested", t.text()));
    if (t.bad()) return;
    t.mem_err = mem.rd_err.exists(t.line) && (!t.write || (t.wmask != '1));
    if (t.lock && t.write) return;
    t.iv = sb.tx.open_iv(-1, t.line, 1'b0, t.write, null);

    // order among the DMA writes of the line
    if (!t.write) begin
      bhn_world q[$];
      sb.worlds_of(t.line, q);
      t.n_lo = sb.dma_count(t.line);
      t.n_hi = t.n_lo;
      addressed.push_back(t);
    end else if (!t.mem_err && !sb.no_check.exists(t.line)) begin
      t.wr_num = sb.dma_write_ready(t.line, t.wline, t.wmask);
    end

    // live holders the access conflicts with
    foreach (sb.tx.set_write[c]) begin
      if (!sb.tx.live_uncommitted(c) || !sb.tx.set_write[c].exists(t.line)) continue;
      if (!t.write && !sb.tx.set_write[c][t.line]) continue;
      t.holders.push_back(sb.tx.cur[c]);
    end
  endfunction

  function void finish(bhn_dma_txn t);
    t.done   = 1'b1;
    t.t_done = now;
    sb.trace(t.line, $sformatf("%s answered %0d", t.text(), t.resp));
    open--;
    if (t.iv != null) t.iv.t1 = now;
    if (t.write) writes_done++;
    else reads_done++;
    if (t.bad()) errors_seen++;
    if (t.lock) excl_seen++;
    check_resp(t);

    // a holder that stayed live from the request to the response met the
    // access at its lookup
    foreach (t.holders[i]) begin
      bhn_tx_rec  r;
      dma_loser_t x;
      r = t.holders[i];
      if (!sb.tx.cur.exists(r.core) || (sb.tx.cur[r.core] != r) || !sb.tx.live_uncommitted(r.core))
        continue;
      x.rec  = r;
      x.line = t.line;
      x.t    = now;
      x.num  = t.num;
      losers.push_back(x);
    end
  endfunction

  function void check_resp(bhn_dma_txn t);
    logic [1:0] want;
    want = t.exp_resp;
    if (t.mem_err && (t.resp == `BHN_AXI_SLVERR)) mem_err_seen++;
    else if (t.resp != want)
      sb.error($sformatf("%s answered %0d, expected %0d", t.text(), t.resp, want));
    if (t.mem_err && (t.resp != `BHN_AXI_SLVERR))
      sb.error($sformatf("%s: its memory read failed, answered %0d", t.text(), t.resp));

    // a write has taken effect by its B
    if (t.write) begin
      if ((t.wr_num < 0) || (t.resp != `BHN_AXI_OKAY)) return;
      if (!sb.dma_write_done(t.line, t.wr_num))
        sb.error($sformatf("%s: no line value of the model holds it at its B", t.text()));
      t.applied = 1'b1;
      applied_seen++;
      return;
    end

    // read data: zero for an error, one version of the line otherwise
    if (t.bad() || (t.mem_err && (t.resp == `BHN_AXI_SLVERR))) begin
      foreach (t.rdata[k])
      if (t.rdata[k] !== '0) sb.error($sformatf("%s: error beat %0d carries data", t.text(), k));
      return;
    end
    if (t.mem_err || sb.no_check.exists(t.line)) return;
    begin
      int         halves[$];
      line_data_t newest;
      foreach (t.rdata[k]) halves.push_back(t.beat_addr(k) / 32);
      reads_checked++;
      if (!sb.dma_read_ok(t.line, t.n_lo, t.n_hi, t.t_req, t.t_first_r, t.rdata, halves)) begin
        newest = sb.gold(t.line);
        sb.error($sformatf(
                 "%s: data %h.. is no value the line held between AR (cycle %0d) and R (cycle %0d) after %0d DMA writes (golden now %h..)",
                 t.text(),
                 t.rdata[0][63:0],
                 t.t_req,
                 t.t_first_r,
                 t.n_lo,
                 newest[halves[0]*256+:64]
                 ));
      end
    end
  endfunction

  // Reads whose address was taken in this cycle
  bhn_dma_txn addressed[$];

  // ==========================================================================
  // Per-cycle work, with the slave outputs sampled at this edge
  // ==========================================================================
  function void tick(longint t, bit arready, bit awready, bit wready, bit rvalid, logic [7:0] rid,
                     logic [255:0] rdata, logic [1:0] rresp, bit rlast, bit bvalid, logic [7:0] bid,
                     logic [1:0] bresp);
    now = t;
    if (t_out_of_reset < 0) t_out_of_reset = now;
    if ((arready || awready) && (t_first_ready < 0)) begin
      t_first_ready = now;
      if (now - t_out_of_reset < longint'(init_min))
        sb.error($sformatf(
                 "AWREADY or ARREADY %0d cycles after reset, initialization takes at least %0d",
                 now - t_out_of_reset,
                 init_min
                 ));
    end
    hold_checks(rvalid, rid, rdata, rresp, rlast, bvalid, bid, bresp);

    // address and data handshakes
    if (o_arvalid && arready) begin
      bhn_dma_txn x;
      x = ar_q.pop_front();
      x.addr_done = 1'b1;
      rd_out[x.id].push_back(x);
      open++;
      requested(x);
      last_move = now;
    end
    if (o_awvalid && awready) begin
      bhn_dma_txn x;
      x = aw_q.pop_front();
      x.addr_done = 1'b1;
      wr_out[x.id].push_back(x);
      open++;
      if (x.w_sent > x.len) requested(x);
      last_move = now;
    end
    if (o_wvalid && wready) begin
      bhn_dma_txn x;
      x = w_q[0];
      x.w_sent++;
      if (x.w_sent > x.len) begin
        void'(w_q.pop_front());
        if (x.addr_done) requested(x);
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
      sb.error($sformatf(
               "%0d DMA transactions accepted and not answered, the port holds %0d", open, entries
               ));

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
      o_wvalid = (w_q.size() > 0) && (w_early || w_q[0].addr_done || (o_awvalid && (o_aw == w_q[0])))
          && !rng.pct(w_gap);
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
    if (p_rvalid && !p_rready &&
        (!rvalid || (rid !== p_rid) || (rdata !== p_rdata) || (rresp !== p_rresp) || (rlast !== p_rlast)))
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
    bhn_dma_txn x;
    int         k;
    last_move = now;
    if (!rd_out.exists(int'(rid)) || (rd_out[int'(rid)].size() == 0)) begin
      sb.error($sformatf("DMA R beat with ID %0d, no read of that ID is outstanding", rid));
      return;
    end
    x = rd_out[int'(rid)][0];
    k = x.rdata.size();
    if (k == 0) x.t_first_r = now;
    x.rdata.push_back(rdata);
    x.rresp.push_back(rresp);
    if (k == 0) x.resp = rresp;
    else if (rresp != x.resp)
      sb.error($sformatf("%s: beat %0d answered %0d after %0d", x.text(), k, rresp, x.resp));
    if (rlast != (k == x.len)) sb.error($sformatf("%s: RLAST %0d on beat %0d", x.text(), rlast, k));
    if (k == x.len) begin
      void'(rd_out[int'(rid)].pop_front());
      finish(x);
    end
  endfunction

  function void take_b(logic [7:0] bid, logic [1:0] bresp);
    bhn_dma_txn x;
    last_move = now;
    if (!wr_out.exists(int'(bid)) || (wr_out[int'(bid)].size() == 0)) begin
      sb.error($sformatf("DMA B with ID %0d, no write of that ID is outstanding", bid));
      return;
    end
    x = wr_out[int'(bid)][0];
    if (x.w_sent <= x.len) begin
      sb.error($sformatf("%s: B before its last W beat", x.text()));
      return;
    end
    void'(wr_out[int'(bid)].pop_front());
    x.resp = bresp;
    finish(x);
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================
  function void final_checks();
    sb.note($sformatf(
            "DMA reads checked %0d, writes taken at B %0d, most candidate values of one line %0d",
            reads_checked,
            applied_seen,
            sb.worlds_most
            ));
    foreach (losers[i]) begin
      dma_loser_t x;
      x = losers[i];
      if (x.rec.commit_status == int'(`BHN_ST_OK))
        sb.error($sformatf(
                 "core %0d ts %h committed, although DMA %0d met it live on line %h",
                 x.rec.core,
                 x.rec.ts,
                 x.num,
                 x.line
                 ));
    end
    if (!idle()) sb.error($sformatf("DMA master still has %0d transactions open", open));
  endfunction
endclass
