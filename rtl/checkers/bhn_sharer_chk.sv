// ============================================================================
// bhn_sharer_chk.sv : written directory entry format assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_sharer_chk #(
    parameter NUM_CORES  = 64,
    parameter SHARER_FMT = 0,
    parameter TAG_W      = 28,
    parameter SLOT_W     = 64,
    parameter WAYS       = 16
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         write,
    input wire [                  2:0] op,
    input wire [$clog2(NUM_CORES)-1:0] core,
    input wire [           SLOT_W-1:0] entry_in,
    input wire [           SLOT_W-1:0] entry_out,
    input wire                         has_spec,
    input wire [      WAYS*SLOT_W-1:0] row_in,
    input wire [      WAYS*SLOT_W-1:0] row_out,
    input wire [             WAYS-1:0] target,
    input wire                         scrub,
    input wire                         request,
    input wire                         req_aborted,
    input wire [                  3:0] d2_req_live,
    input wire                         d2_write_back
);

  localparam CORE_W = $clog2(NUM_CORES);
  localparam GROUP_SIZE = (NUM_CORES > 16) ? NUM_CORES / 16 : 1;
  localparam F0_SHARERS = 3 + TAG_W;
  localparam F0_PVALID = 21 + TAG_W;
  localparam F0_SPEC_RD = 24 + TAG_W;
  localparam F0_EPOCH = 27 + TAG_W;
  localparam F0_SPEC_WR = 33 + TAG_W;
  localparam F0_OVF = 34 + TAG_W;
  localparam F0_END = 35 + TAG_W;
  localparam F1_VECTOR = 2 + TAG_W;
  localparam SPTR_W = CORE_W + 3;
  localparam F1_SPTR = F1_VECTOR + NUM_CORES;
  localparam F1_SPEC_WR = F1_SPTR + 2 * SPTR_W;
  localparam F1_OVF = F1_SPEC_WR + 1;
  localparam F1_END = F1_VECTOR + NUM_CORES + 2 * SPTR_W + 2;

  // Both layouts are read from a padded copy, so the fields of the format
  // not in use stay inside the vector.
  localparam PAD_W = SLOT_W + NUM_CORES + 2 * SPTR_W + 64;

  localparam [2:0] ENC_OWNER = 3'd1;
  localparam [2:0] ENC_ADD = 3'd2;
  localparam [2:0] ENC_REMOVE = 3'd3;
  localparam [2:0] ENC_CLEAR = 3'd4;

  // ==========================================================================
  // Entry views
  // ==========================================================================
  function automatic logic [NUM_CORES-1:0] holders(logic [PAD_W-1:0] entry);
    logic [NUM_CORES-1:0] held;
    held = '0;
    if (entry[1:0] != 2'd0) begin
      if (SHARER_FMT != 0) begin
        held = entry[F1_VECTOR+:NUM_CORES];
      end else if (entry[2+TAG_W]) begin
        for (int c = 0; c < NUM_CORES; c++) held[c] = entry[F0_SHARERS+c/GROUP_SIZE];
      end else begin
        for (int k = 0; k < 3; k++) begin
          if (entry[F0_PVALID+k]) held[entry[F0_SHARERS+6*k+:CORE_W]] = 1'b1;
        end
      end
    end
    return held;
  endfunction

  function automatic logic well_formed(logic [PAD_W-1:0] entry);
    logic [1:0] state;
    logic [2:0] pvalid;
    state  = entry[1:0];
    pvalid = entry[F0_PVALID+:3];
    // A poisoned slot holds nothing but its state
    if (state == 2'd3) return (entry >> 2) == '0;
    if (state == 2'd0) return (entry == '0);
    if (SHARER_FMT == 0) begin
      for (int b = F0_END; b < SLOT_W; b++) if (entry[b]) return 1'b0;
      if ((entry[F0_SPEC_RD+:3] & ~pvalid) != 3'b000) return 1'b0;
      if (entry[F0_SPEC_WR] && (state != 2'd2)) return 1'b0;
      if (entry[F0_OVF] && !entry[2+TAG_W]) return 1'b0;
      if (entry[2+TAG_W]) return (state == 2'd1) && (pvalid == 3'b000) && !entry[F0_SPEC_WR];
      for (int k = 0; k < 3; k++) begin
        if (pvalid[k] && (int'(entry[F0_SHARERS+6*k+:6]) >= NUM_CORES)) return 1'b0;
        for (int j = k + 1; j < 3; j++) begin
          if (pvalid[k] && pvalid[j] && (entry[F0_SHARERS+6*k+:6] == entry[F0_SHARERS+6*j+:6]))
            return 1'b0;
        end
      end
      if (state == 2'd2) return (pvalid == 3'b001);
      return (pvalid != 3'b000);
    end else begin
      for (int b = F1_END; b < SLOT_W; b++) if (entry[b]) return 1'b0;
      for (int k = 0; k < 2; k++) begin
        logic [SPTR_W-1:0] pointer;
        pointer = entry[F1_SPTR+k*SPTR_W+:SPTR_W];
        if (!pointer[CORE_W] && (pointer != '0)) return 1'b0;
        if (pointer[CORE_W] && !entry[F1_VECTOR+int'(pointer[CORE_W-1:0])]) return 1'b0;
      end
      if (entry[F1_SPTR+CORE_W] && entry[F1_SPTR+SPTR_W+CORE_W]
          && (entry[F1_SPTR+:CORE_W] == entry[F1_SPTR+SPTR_W+:CORE_W]))
        return 1'b0;
      if (entry[F1_SPEC_WR] && !((state == 2'd2) && entry[F1_SPTR+CORE_W]
          && entry[F1_VECTOR+int'(entry[F1_SPTR+:CORE_W])]))
        return 1'b0;
      if (state == 2'd2) return $onehot(entry[F1_VECTOR+:NUM_CORES]);
      return (entry[F1_VECTOR+:NUM_CORES] != '0);
    end
  endfunction

  function automatic logic coarse(logic [PAD_W-1:0] entry);
    return (SHARER_FMT == 0) && (entry[1:0] != 2'd0) && entry[2+TAG_W];
  endfunction

  function automatic logic [NUM_CORES-1:0] core_bit(logic [CORE_W-1:0] core_id);
    logic [NUM_CORES-1:0] one_hot;
    one_hot          = '0;
    one_hot[core_id] = 1'b1;
    return one_hot;
  endfunction

  // The entry records a speculative bit of the core in the epoch, or counts
  // it as a reader through overflow.
  function automatic logic records(logic [PAD_W-1:0] entry, logic [CORE_W-1:0] core_id,
                                   logic [1:0] epoch);
    logic [NUM_CORES-1:0] held;
    held = holders(entry);
    if (entry[1:0] == 2'd0) return 1'b0;
    if (SHARER_FMT == 0) begin
      if (entry[F0_OVF] && held[core_id]) return 1'b1;
      if (entry[2+TAG_W]) return 1'b0;
      for (int k = 0; k < 3; k++) begin
        if (entry[F0_PVALID+k] && (entry[F0_SHARERS+6*k+:CORE_W] == core_id)
            && (entry[F0_EPOCH+2*k+:2] == epoch)
            && (entry[F0_SPEC_RD+k] || ((k == 0) && entry[F0_SPEC_WR])))
          return 1'b1;
      end
    end else begin
      if (entry[F1_OVF] && held[core_id]) return 1'b1;
      for (int k = 0; k < 2; k++) begin
        if (entry[F1_SPTR+k*SPTR_W+CORE_W] && (entry[F1_SPTR+k*SPTR_W+:CORE_W] == core_id)
            && (entry[F1_SPTR+k*SPTR_W+CORE_W+1+:2] == epoch))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Row checks
  // ==========================================================================
  logic [3:0] req_live;
  logic       write_back;
  logic [1:0] req_epoch;
  logic       row_formed;
  logic       row_no_new_holder;
  logic       own_kept;

  // Requester one stage back
  always_ff @(posedge clk) begin
    req_live   <= d2_req_live;
    write_back <= d2_write_back;
  end

  always_comb begin
    req_epoch         = {req_live[3] || req_live[2], req_live[3] || req_live[1]};
    row_formed        = 1'b1;
    row_no_new_holder = 1'b1;
    own_kept          = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      logic [PAD_W-1:0] old_way;
      logic [PAD_W-1:0] new_way;
      old_way = {{(PAD_W - SLOT_W) {1'b0}}, row_in[w*SLOT_W+:SLOT_W]};
      new_way = {{(PAD_W - SLOT_W) {1'b0}}, row_out[w*SLOT_W+:SLOT_W]};
      if (!well_formed(new_way)) row_formed = 1'b0;
      if (!target[w] && ((holders(new_way) & ~holders(old_way)) != '0)) row_no_new_holder = 1'b0;
      if (target[w] && (req_live != 4'b0000) && records(
              old_way, core, req_epoch
          ) && !records(
              new_way, core, req_epoch
          ))
        own_kept = 1'b0;
    end
  end

  wire [    PAD_W-1:0] in_pad;
  wire [    PAD_W-1:0] out_pad;
  wire [NUM_CORES-1:0] held_before;
  wire [NUM_CORES-1:0] held_after;
  wire [NUM_CORES-1:0] requester;
  wire                 out_spec;

  assign in_pad      = {{(PAD_W - SLOT_W) {1'b0}}, entry_in};
  assign out_pad     = {{(PAD_W - SLOT_W) {1'b0}}, entry_out};
  assign held_before = holders(in_pad);
  assign held_after  = holders(out_pad);
  assign requester   = core_bit(core);
  assign out_spec    = (|(out_pad[F0_SPEC_RD+:3] & out_pad[F0_PVALID+:3])) || out_pad[F0_SPEC_WR];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Format
  // ==========================================================================
  written_well_formed :
  assert property (write |-> well_formed(out_pad))
  else $error("malformed directory entry written");

  row_well_formed :
  assert property (write |-> row_formed)
  else $error("malformed directory entry in a written row");

  resolution_adds_no_holder :
  assert property (write |-> row_no_new_holder)
  else $error("way outside the lookup target gained a holder");

  scrub_writes_no_target :
  assert property (write && scrub |-> target == '0)
  else $error("scrub visit encoded a way");

  own_live_bits_kept :
  assert property (write && request && !write_back && !req_aborted |-> own_kept)
  else $error("request cleared its own live speculative bit");

  has_spec_matches :
  assert property (write && (SHARER_FMT == 0) |-> has_spec == out_spec)
  else $error("speculation flag does not match the entry");

  // ==========================================================================
  // Holder updates
  // ==========================================================================
  owner_alone :
  assert property (write && op == ENC_OWNER |-> out_pad[1:0] == 2'd2 && held_after == requester)
  else $error("single owner not the requester alone");

  add_keeps_holders :
  assert property (write && op == ENC_ADD |-> held_after[core] && ((held_before & ~held_after) == '0))
  else $error("added sharer lost a holder or missed the requester");

  coarse_only_at_fourth :
  assert property (write && op == ENC_ADD && coarse(
      out_pad
  ) && !coarse(
      in_pad
  ) |-> $countones(
      held_before
  ) == 3 && !held_before[core])
  else $error("coarse mode entered before the fourth sharer");

  remove_drops_requester :
  assert property (write && op == ENC_REMOVE && !coarse(
      in_pad
  ) |-> held_after == (held_before & ~requester))
  else $error("removal changed another holder or kept the requester");

  remove_coarse_unchanged :
  assert property (write && op == ENC_REMOVE && coarse(in_pad) |-> held_after == held_before)
  else $error("removal changed coarse group bits");

  clear_invalid :
  assert property (write && op == ENC_CLEAR |-> out_pad == '0)
  else $error("cleared entry not invalid");

endmodule

bind bhn_dir_pipe bhn_sharer_chk #(
    .NUM_CORES (NUM_CORES),
    .SHARER_FMT(SHARER_FMT),
    .TAG_W     (TAG_W),
    .SLOT_W    (SLOT_W),
    .WAYS      (WAYS)
) u_sharer_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .write        (d3_write_reg),
    .op           (d3_op_reg),
    .core         (d3_src_reg),
    .entry_in     (d3_entry),
    .entry_out    (new_entry),
    .has_spec     (new_has_spec),
    .row_in       (d3_row_reg),
    .row_out      (d3_row_new),
    .target       (d3_target_reg),
    .scrub        (d3_scrub_reg),
    .request      (d3_request),
    .req_aborted  (d3_abort_reg && abr_cores[d3_src_reg]),
    .d2_req_live  (d2_req_live_reg),
    .d2_write_back(u_decide.write_back)
);
