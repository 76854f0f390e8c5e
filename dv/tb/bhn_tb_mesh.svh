// ============================================================================
// bhn_tb_mesh.svh : mesh model with link credits and latency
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
  logic [`BHN_DAT_W-1:0] f;
  longint                t;
} mesh_ent_t;

typedef class bhn_axi_mem;

class bhn_mesh;
  bhn_axi_mem mem;
  bhn_cfg     cfg;
  bhn_rng     rng;
  bhn_sb      sb;
  bhn_core    cores            [];
  longint     now;
  longint     last_move;

  // ==========================================================================
  // Core to slice
  // ==========================================================================
  mesh_ent_t  req_q            [$ ];
  mesh_ent_t  rsp_q            [$ ];
  mesh_ent_t  dat_q            [$ ];
  int         cr_req;
  int         cr_rsp;
  int         cr_dat;
  int         starve_rsp;
  int         starve_dat;
  int         req_credits_seen;
  longint     first_req_credit;

  // ==========================================================================
  // Slice to core, and core to core
  // ==========================================================================
  mesh_ent_t  snp_fly          [$ ];
  mesh_ent_t  rsp_fly          [$ ];
  mesh_ent_t  dat_fly          [$ ];
  mesh_ent_t  c2c_fly          [$ ];
  int         snp_owed;
  int         rsp_owed;
  int         dat_owed;
  int         snp_held;
  int         rsp_held;
  int         dat_held;
  int         stray_rsp;

  // Dirty lines the cores sent home since reset, each owed one memory write
  int         home_lines;

  // The first router frees its slot a hop after it takes the flit, and the
  // rest of the crossing latency lies beyond it
  longint     snp_free         [$ ];
  longint     rsp_free         [$ ];
  longint     dat_free         [$ ];

  // ==========================================================================
  // Values driven on the next cycle
  // ==========================================================================
  bit         o_req_valid;
  req_flit_t  o_req_flit;
  bit         o_rsp_valid;
  rsp_flit_t  o_rsp_flit;
  bit         o_dat_valid;
  dat_flit_t  o_dat_flit;
  bit         o_snp_credit;
  bit         o_rsp_credit;
  bit         o_dat_credit;

  // Input buffer sizes of the slice
  localparam int REQ_BUF = 8;
  localparam int RSP_BUF = 4;
  localparam int DAT_BUF = 4;

  function new(bhn_cfg cfg, bhn_rng rng, bhn_sb sb);
    this.cfg = cfg;
    this.rng = rng;
    this.sb  = sb;
  endfunction

  function void reset();
    home_lines = 0;
    req_q.delete();
    rsp_q.delete();
    dat_q.delete();
    snp_fly.delete();
    rsp_fly.delete();
    dat_fly.delete();
    c2c_fly.delete();
    snp_free.delete();
    rsp_free.delete();
    dat_free.delete();
    cr_req           = 0;
    cr_rsp           = 0;
    cr_dat           = 0;
    starve_rsp       = 0;
    starve_dat       = 0;
    req_credits_seen = 0;
    first_req_credit = -1;
    snp_owed         = cfg.snp_depth;
    rsp_owed         = cfg.rsp_depth;
    dat_owed         = cfg.dat_depth;
    snp_held         = 0;
    rsp_held         = 0;
    dat_held         = 0;
    stray_rsp        = 0;
    o_req_valid      = 0;
    o_req_flit       = '0;
    o_rsp_flit       = '0;
    o_dat_flit       = '0;
    o_rsp_valid      = 0;
    o_dat_valid      = 0;
    o_snp_credit     = 0;
    o_rsp_credit     = 0;
    o_dat_credit     = 0;
  endfunction

  function bit idle();
    return (req_q.size() == 0) && (rsp_q.size() == 0) && (dat_q.size() == 0) &&
        (snp_fly.size() == 0) && (rsp_fly.size() == 0) && (dat_fly.size() == 0) &&
        (c2c_fly.size() == 0);
  endfunction

  // ==========================================================================
  // Core side
  // ==========================================================================
  function mesh_ent_t entry(logic [`BHN_DAT_W-1:0] flit);
    mesh_ent_t item;
    item.f = flit;
    item.t = now + longint'(cfg.mesh_lat);
    return item;
  endfunction

  // A core may be given a longer REQ or RSP path, so its flits overtake or
  // trail those of other cores. The order of one core's flits is kept.
  function void insert_by_time(ref mesh_ent_t flits[$], input mesh_ent_t item);
    int at;
    at = flits.size();
    while ((at > 0) && (flits[at-1].t > item.t)) at--;
    flits.insert(at, item);
  endfunction

  function void send_req(int src, req_flit_t flit);
    mesh_ent_t item;
    item = entry(`BHN_DAT_W'(flit));
    if (cfg.req_extra.exists(src)) item.t += longint'(cfg.req_extra[src]);
    insert_by_time(req_q, item);
  endfunction

  function void send_rsp(int src, rsp_flit_t flit);
    mesh_ent_t item;
    item = entry(`BHN_DAT_W'(flit));
    if (cfg.rsp_extra.exists(src)) item.t += longint'(cfg.rsp_extra[src]);
    insert_by_time(rsp_q, item);
  endfunction

  function void send_dat(int src, dat_flit_t flit);
    dat_q.push_back(entry(flit));
  endfunction

  function void send_c2c(int src, dat_flit_t flit);
    c2c_fly.push_back(entry(flit));
  endfunction

  // ==========================================================================
  // Per-cycle work, with the slice outputs sampled at this edge
  // ==========================================================================
  function void tick(longint cycle, bit req_credit, bit rsp_credit, bit dat_credit, bit snp_valid,
                     snp_flit_t snp_flit, bit rsp_valid, rsp_flit_t rsp_flit, bit dat_valid,
                     dat_flit_t dat_flit);
    now = cycle;

    // credits from the slice
    if (req_credit) begin
      if (first_req_credit < 0) first_req_credit = now;
      cr_req++;
      req_credits_seen++;
    end
    if (rsp_credit) cr_rsp++;
    if (dat_credit) cr_dat++;
    if (cr_req > REQ_BUF) sb.error($sformatf("REQ credits %0d exceed the buffer", cr_req));
    if (cr_rsp > RSP_BUF) sb.error($sformatf("RSP credits %0d exceed the buffer", cr_rsp));
    if (cr_dat > DAT_BUF) sb.error($sformatf("DAT credits %0d exceed the buffer", cr_dat));

    // flits from the slice
    if (snp_valid) begin
      if (snp_held == 0) sb.error("SNP flit sent with no credit");
      else snp_held--;
      snp_free.push_back(now + longint'(cfg.credit_lat));
      snp_fly.push_back(entry(`BHN_DAT_W'(snp_flit)));
      last_move = now;
    end
    if (rsp_valid) begin
      note_rsp(rsp_flit);
      if (rsp_held == 0) sb.error("RSP flit sent with no credit");
      else rsp_held--;
      rsp_free.push_back(now + longint'(cfg.credit_lat));
      rsp_fly.push_back(entry(`BHN_DAT_W'(rsp_flit)));
      last_move = now;
    end
    if (dat_valid) begin
      note_dat(dat_flit);
      if (dat_held == 0) sb.error("DAT flit sent with no credit");
      else dat_held--;
      dat_free.push_back(now + longint'(cfg.credit_lat));
      dat_fly.push_back(entry(dat_flit));
      last_move = now;
    end

    // slots freed
    while ((snp_free.size() > 0) && (snp_free[0] <= now)) begin
      void'(snp_free.pop_front());
      snp_owed++;
    end
    while ((rsp_free.size() > 0) && (rsp_free[0] <= now)) begin
      void'(rsp_free.pop_front());
      rsp_owed++;
    end
    while ((dat_free.size() > 0) && (dat_free[0] <= now)) begin
      void'(dat_free.pop_front());
      dat_owed++;
    end

    // deliveries
    while ((snp_fly.size() > 0) && (snp_fly[0].t <= now)) begin
      deliver_snp(snp_flit_t'(snp_fly[0].f));
      void'(snp_fly.pop_front());
    end
    while ((rsp_fly.size() > 0) && (rsp_fly[0].t <= now)) begin
      deliver_rsp(rsp_flit_t'(rsp_fly[0].f));
      void'(rsp_fly.pop_front());
    end
    while ((dat_fly.size() > 0) && (dat_fly[0].t <= now)) begin
      deliver_dat(dat_fly[0].f);
      void'(dat_fly.pop_front());
    end
    while ((c2c_fly.size() > 0) && (c2c_fly[0].t <= now)) begin
      deliver_dat(c2c_fly[0].f);
      void'(c2c_fly.pop_front());
    end
  endfunction

  // Called after the cores have run, so a flit queued this cycle with zero
  // latency can still go
  function void drive();
    // credits back to the slice, withheld at random
    o_snp_credit = credit_back(snp_owed, snp_held, cfg.bp_snp);
    o_rsp_credit = credit_back(rsp_owed, rsp_held, cfg.bp_rsp_out);
    o_dat_credit = credit_back(dat_owed, dat_held, cfg.bp_dat_out);

    // flits into the slice
    o_req_valid = 1'b0;
    o_rsp_valid = 1'b0;
    o_dat_valid = 1'b0;
    if ((req_q.size() > 0) && (req_q[0].t <= now) && (cr_req > 0) && !rng.pct(cfg.bp_req)) begin
      o_req_valid = 1'b1;
      o_req_flit  = req_flit_t'(req_q[0].f);
      note_req(o_req_flit);
      void'(req_q.pop_front());
      cr_req--;
      last_move = now;
    end
    if ((rsp_q.size() > 0) && (rsp_q[0].t <= now)) begin
      if ((cr_rsp > 0) && !rng.pct(cfg.bp_rsp_in)) begin
        o_rsp_valid = 1'b1;
        o_rsp_flit  = rsp_flit_t'(rsp_q[0].f);
        void'(rsp_q.pop_front());
        cr_rsp--;
        last_move = now;
      end
      if (o_rsp_valid || (cr_rsp > 0)) starve_rsp = 0;
      else starve_rsp++;
    end else begin
      starve_rsp = 0;
    end
    if ((dat_q.size() > 0) && (dat_q[0].t <= now)) begin
      if ((cr_dat > 0) && !rng.pct(cfg.bp_dat_in)) begin
        o_dat_valid = 1'b1;
        o_dat_flit  = dat_q[0].f;
        void'(dat_q.pop_front());
        cr_dat--;
        last_move = now;
      end
      if (o_dat_valid || (cr_dat > 0)) starve_dat = 0;
      else starve_dat++;
    end else begin
      starve_dat = 0;
    end

    // RSP and DAT are always sunk, so a due flit never waits long for a credit
    if (starve_rsp == 64) sb.error("RSP into the slice has had no credit for 64 cycles");
    if (starve_dat == 64) sb.error("DAT into the slice has had no credit for 64 cycles");
  endfunction

  function bit credit_back(ref int owed, ref int held, input int withhold_pct);
    if ((owed <= 0) || rng.pct(withhold_pct)) return 1'b0;
    owed--;
    held++;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Far atomics seen at the slice ports
  // ==========================================================================
  function bhn_req atomic_of(int node, int tag);
    bhn_req request;
    if ((node >= cfg.num_cores) || !cores[node].pend.exists(tag)) return null;
    request = cores[node].pend[tag];
    return request.atomic ? request : null;
  endfunction

  // REQ takes every flit it is given, in the order given. CreditReturn and
  // the transaction requests carry tags too, so the opcode must match.
  function void note_req(req_flit_t flit);
    bhn_req request;
    request = atomic_of(int'(flit[`BHN_REQ_SRC]), int'(flit[`BHN_REQ_TAG]));
    if ((request != null) && (flit[`BHN_REQ_OP] == request.op) && (request.addr[2:0] == 0))
      sb.atomic_taken(request);
  endfunction

  function void note_rsp(rsp_flit_t flit);
    bhn_req request;
    request = atomic_of(int'(flit[`BHN_RSP_NODE]), int'(flit[`BHN_RSP_TAG]));
    if ((request != null) && ((flit[`BHN_RSP_OP] == `BHN_RSP_RETRY_ACK) ||
                              (flit[`BHN_RSP_OP] == `BHN_RSP_COMP)))
      sb.atomic_dropped(request);
  endfunction

  function void note_dat(dat_flit_t flit);
    bhn_req request;
    if ((flit[`BHN_DAT_OP] != `BHN_DAT_COMP_DATA) || flit[`BHN_DAT_BEAT]) return;
    request = atomic_of(int'(flit[`BHN_DAT_NODE]), int'(flit[`BHN_DAT_TAG]));
    if (request != null) sb.atomic_served(request);
  endfunction

  // ==========================================================================
  // Slice outputs
  // ==========================================================================
  function void deliver_snp(snp_flit_t flit);
    logic [47:0] addr;
    if (flit[`BHN_SNP_OP] == `BHN_SNP_ABORT) begin
      deliver_abort(flit);
      return;
    end
    sb.snoops++;
    if (flit[`BHN_SNP_TAG] >= 128) sb.evict_snoops++;
    if (flit[`BHN_SNP_TGT] == 0) sb.error("snoop with an empty target vector");
    addr = flit[`BHN_SNP_ADDR];
    if ($isunknown(addr) || (addr[8:6] != 3'(cfg.slice_id)))
      sb.error($sformatf("snoop address %h is not of this slice", addr));

    // unused fields are zero (Bayburt-HN Interface Specification, section 6.4)
    if ((flit[`BHN_SNP_CAUSE] != 0) || (flit[`BHN_SNP_EPOCH] != 0))
      sb.error($sformatf("snoop op %0h carries cause %0h epoch %0h", flit[`BHN_SNP_OP],
                         flit[`BHN_SNP_CAUSE], flit[`BHN_SNP_EPOCH]));
    if ((flit[`BHN_SNP_OP] == `BHN_SNP_INV) &&
        ((flit[`BHN_SNP_RQ_NODE] != 0) || (flit[`BHN_SNP_RQ_TAG] != 0)))
      sb.error($sformatf("SnpInv carries requester %0d tag %0d", flit[`BHN_SNP_RQ_NODE],
                         flit[`BHN_SNP_RQ_TAG]));
    to_targets(flit, "snoop");
  endfunction

  // An Abort carries only its target vector, cause and epoch (Bayburt-HN
  // Interface Specification, section 6.4)
  function void deliver_abort(snp_flit_t flit);
    sb.tx_aborts++;
    if (flit[`BHN_SNP_TGT] == 0) sb.error("Abort with an empty target vector");
    if ((flit[`BHN_SNP_TAG] != 0) || (flit[`BHN_SNP_ADDR] != 0) || (flit[`BHN_SNP_RQ_NODE] != 0) ||
        (flit[`BHN_SNP_RQ_TAG] != 0))
      sb.error($sformatf("Abort carries tag %0d addr %h requester %0d tag %0d",
                         flit[`BHN_SNP_TAG], flit[`BHN_SNP_ADDR], flit[`BHN_SNP_RQ_NODE],
                         flit[`BHN_SNP_RQ_TAG]));
    to_targets(flit, "Abort");
  endfunction

  function void to_targets(snp_flit_t flit, string kind);
    logic [63:0] targets;
    targets = flit[`BHN_SNP_TGT];
    for (int i = 0; i < 64; i++) begin
      if (!targets[i]) continue;
      if (i >= cfg.num_cores) sb.error($sformatf("%s to core %0d out of range", kind, i));
      else cores[i].recv_snp(flit);
    end
  endfunction

  function void deliver_rsp(rsp_flit_t flit);
    int node;
    node = int'(flit[`BHN_RSP_NODE]);
    if (node >= cfg.num_cores) begin
      stray_rsp++;
      sb.note($sformatf("RSP op %0h to node %0d out of range", flit[`BHN_RSP_OP], node));
      return;
    end
    if (flit[`BHN_RSP_OP] == `BHN_RSP_RETRY_ACK) sb.saw_retry(node);
    if (flit[`BHN_RSP_OP] == `BHN_RSP_CRD_GRANT) sb.saw_grant(node);
    cores[node].recv_rsp(flit);
  endfunction

  function void deliver_dat(dat_flit_t flit);
    int node;
    node = int'(flit[`BHN_DAT_NODE]);
    if (node >= cfg.num_cores) begin
      sb.error($sformatf("DAT to node %0d out of range", node));
      return;
    end
    cores[node].recv_dat(flit);
  endfunction
endclass
