// ============================================================================
// bhn_tb_mem.svh : AXI4 memory model holding the memory image
// ============================================================================

// Lint follows class members only inside their own class, so members
// set or read through handles are reported as unused or undriven, and so are
// the flit fields a function leaves alone. Constructor arguments take the
// names of the members they set. Class files are named for the testbench.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */

typedef struct {
  int         id;
  line_t      line;
  longint     t;
  line_data_t d;
  bit         err;
} mem_rd_t;

typedef struct {
  int    id;
  line_t line;
} mem_aw_t;

typedef struct {
  logic [255:0] d;
  logic [31:0]  strb;
  bit           last;
} mem_w_t;

typedef struct {
  int         id;
  longint     t;
  bit         err;
  line_t      line;
  line_data_t d;
} mem_b_t;

class bhn_axi_mem;
  bhn_cfg             cfg;
  bhn_rng             rng;
  bhn_sb              sb;
  longint             now;
  longint             last_move;

  // image and injected errors
  line_data_t         img        [line_t];
  bit                 rd_err     [line_t];
  bit                 wr_err     [line_t];

  // channels
  mem_rd_t            rd_q       [     $];
  int                 r_beat;
  mem_aw_t            aw_q       [     $];
  mem_w_t             w_q        [     $];
  mem_b_t             b_q        [     $];
  int                 wr_open    [line_t];
  int                 landed;

  // time of the last AR and of the last R beat of each line
  longint             ar_time    [line_t];
  longint             r_time     [line_t];

  // counts
  int                 reads;
  int                 writes;
  int                 reads_err;
  int                 writes_err;

  // values driven on the next cycle
  bit                 o_arready;
  bit                 o_awready;
  bit                 o_wready;
  bit                 o_rvalid;
  int                 o_rid;
  logic       [255:0] o_rdata;
  logic       [  1:0] o_rresp;
  bit                 o_rlast;
  bit                 o_bvalid;
  int                 o_bid;
  logic       [  1:0] o_bresp;

  function new(bhn_cfg cfg, bhn_rng rng, bhn_sb sb);
    this.cfg = cfg;
    this.rng = rng;
    this.sb  = sb;
  endfunction

  // The image survives a reset, the transfers in flight do not
  function void reset();
    landed = 0;
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    wr_open.delete();
    r_beat    = 0;
    o_arready = 0;
    o_awready = 0;
    o_wready  = 0;
    o_rvalid  = 0;
    o_bvalid  = 0;
    o_rid     = 0;
    o_bid     = 0;
    o_rdata   = '0;
    o_rresp   = '0;
    o_rlast   = 0;
    o_bresp   = '0;
  endfunction

  function void clear_counts();
    ar_time.delete();
    r_time.delete();
    reads      = 0;
    writes     = 0;
    reads_err  = 0;
    writes_err = 0;
  endfunction

  function bit idle();
    return (rd_q.size() == 0) && (aw_q.size() == 0) && (w_q.size() == 0) && (b_q.size() == 0);
  endfunction

  // With +MEM_ORDER_NOTE an ordering fault is only counted, so a run can go on
  // to the data checks, which see old data for an overtaking read
  bit order_note;
  int order_faults;

  function void order_error(string msg);
    order_faults++;
    if (order_note) begin
      if (order_faults <= 3) sb.note(msg);
    end else begin
      sb.error(msg);
    end
  endfunction

  function line_data_t read(line_t line);
    if (img.exists(line)) return img[line];
    return init_pattern(line);
  endfunction

  function void check_addr(string channel, logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                           logic [1:0] burst);
    if ((len != `BHN_AXI_LEN_LINE) || (size != `BHN_AXI_SIZE_BEAT) ||
        (burst != `BHN_AXI_BURST_INCR))
      sb.error($sformatf("%s %h: len %0d size %0d burst %0d", channel, addr, len, size, burst));
    if (addr[5:0] != 0) sb.error($sformatf("%s %h not line aligned", channel, addr));
    if (addr[8:6] != 3'(cfg.slice_id))
      sb.error($sformatf("%s %h not of this slice", channel, addr));
  endfunction

  // ==========================================================================
  // Per-cycle work, with the master outputs sampled at this edge
  // ==========================================================================
  function void tick(longint cycle, bit arvalid, logic [7:0] arid, logic [47:0] araddr,
                     logic [7:0] arlen, logic [2:0] arsize, logic [1:0] arburst, bit rready,
                     bit awvalid, logic [7:0] awid, logic [47:0] awaddr, logic [7:0] awlen,
                     logic [2:0] awsize, logic [1:0] awburst, bit wvalid, logic [255:0] wdata,
                     logic [31:0] wstrb, bit wlast, bit bready);
    mem_rd_t read_entry;
    mem_aw_t address;
    mem_w_t  beat;
    mem_b_t  response;
    int      delay;
    now = cycle;

    // read address
    if (arvalid && o_arready) begin
      check_addr("AR", araddr, arlen, arsize, arburst);
      read_entry.id   = int'(arid);
      read_entry.line = araddr[47:6];
      delay           = cfg.mem_lat - 1 +
                        ((cfg.mem_jitter > 0) ? rng.range(cfg.mem_jitter + 1) : 0);
      read_entry.t    = now + longint'(delay);
      if ((rd_q.size() > 0) && (read_entry.t < rd_q[$].t)) read_entry.t = rd_q[$].t;
      read_entry.d    = read(read_entry.line);
      read_entry.err  = rd_err.exists(read_entry.line);
      if (wr_open.exists(read_entry.line))
        order_error($sformatf("AR for %h while a write to it awaits its B response",
                              read_entry.line));
      rd_q.push_back(read_entry);
      ar_time[read_entry.line] = now;
      reads++;
      if (read_entry.err) reads_err++;
      last_move = now;
    end

    // read data
    if (o_rvalid && rready) begin
      r_beat++;
      if (r_beat == 2) begin
        r_time[rd_q[0].line] = now;
        void'(rd_q.pop_front());
        r_beat = 0;
      end
      last_move = now;
    end

    // write address and data beats
    if (awvalid && o_awready) begin
      check_addr("AW", awaddr, awlen, awsize, awburst);
      address.id   = int'(awid);
      address.line = awaddr[47:6];
      if (wr_open.exists(address.line))
        order_error($sformatf("AW for %h while an older write to it awaits its B response",
                              address.line));
      wr_open[address.line] = wr_open.exists(address.line) ? wr_open[address.line] + 1 : 1;
      aw_q.push_back(address);
      last_move = now;
    end
    if (wvalid && o_wready) begin
      beat.d    = wdata;
      beat.strb = wstrb;
      beat.last = wlast;
      w_q.push_back(beat);
      last_move = now;
    end

    // whole line written
    while ((aw_q.size() > 0) && (w_q.size() >= 2)) begin
      line_data_t data;
      address = aw_q.pop_front();
      if (w_q[0].last || !w_q[1].last) sb.error($sformatf("W last misplaced for %h", address.line));
      if ((w_q[0].strb != '1) || (w_q[1].strb != '1))
        sb.error($sformatf("partial W strobes for %h", address.line));
      data[255:0]   = w_q[0].d;
      data[511:256] = w_q[1].d;
      void'(w_q.pop_front());
      void'(w_q.pop_front());
      response.id   = address.id;
      delay         = cfg.mem_lat - 1;
      response.t    = now + longint'(delay);
      response.err  = wr_err.exists(address.line);
      response.line = address.line;
      response.d    = data;
      sb.check_written(address.line, data);
      writes++;
      if (response.err) writes_err++;
      b_q.push_back(response);
    end

    // A write lands when its response is taken, so a read that overtakes it
    // gets the old line
    if (o_bvalid && bready) begin
      response = b_q.pop_front();
      landed++;
      if (!response.err) img[response.line] = response.d;
      if (wr_open.exists(response.line)) begin
        wr_open[response.line]--;
        if (wr_open[response.line] == 0) wr_open.delete(response.line);
      end
      last_move = now;
    end

    // next values, held until taken
    o_arready = !rng.pct(cfg.mem_bp);
    o_awready = !rng.pct(cfg.mem_bp);
    o_wready  = !rng.pct(cfg.mem_bp);
    if (!o_rvalid || rready) begin
      o_rvalid = (rd_q.size() > 0) && (rd_q[0].t <= now) && !rng.pct(cfg.mem_bp);
      if (o_rvalid) begin
        o_rid   = rd_q[0].id;
        o_rdata = rd_q[0].d[r_beat*256+:256];
        o_rresp = rd_q[0].err ? `BHN_AXI_SLVERR : `BHN_AXI_OKAY;
        o_rlast = (r_beat == 1);
      end
    end
    if (!o_bvalid || bready) begin
      o_bvalid = (b_q.size() > 0) && (b_q[0].t <= now) && !rng.pct(cfg.mem_bp);
      if (o_bvalid) begin
        o_bid   = b_q[0].id;
        o_bresp = b_q[0].err ? `BHN_AXI_SLVERR : `BHN_AXI_OKAY;
      end
    end
  endfunction
endclass
