// ============================================================================
// bhn_sharer_dec.v : directory entry decode into holders and speculation
// ============================================================================
`include "bhn_defs.vh"

module bhn_sharer_dec #(
    parameter NUM_CORES  = 64,
    parameter SHARER_FMT = 0,
    parameter TAG_W      = 28,
    parameter SLOT_W     = 64
) (
    input  wire [             SLOT_W-1:0] entry,
    input  wire [        NUM_CORES*4-1:0] live_map,
    input  wire [        NUM_CORES*4-1:0] dead_map,
    input  wire [  $clog2(NUM_CORES)-1:0] req_core,
    input  wire [                    3:0] req_live,
    output wire [       `BHN_STATE_W-1:0] state,
    output wire [              TAG_W-1:0] tag,
    output reg  [          NUM_CORES-1:0] holders,
    output reg  [  $clog2(NUM_CORES)-1:0] owner,
    output reg  [$clog2(NUM_CORES+1)-1:0] count,
    output reg                            has_spec,
    output reg                            live_spec,
    output reg  [                    2:0] stale_ptr,
    output reg                            stale_wr,
    output reg  [                    2:0] spec_live,
    output reg                            wr_live,
    output reg                            wr_dead,
    output reg                            own_exact,
    output reg                            own_live
);

  // ==========================================================================
  // Entry layout
  // ==========================================================================
  `include "bhn_dir_entry.vh"

  localparam CORE_W = $clog2(NUM_CORES);
  localparam CNT_W = $clog2(NUM_CORES + 1);
  localparam [31:0] SAT_COUNT = (NUM_CORES < 4) ? NUM_CORES : 4;



  // ==========================================================================
  // Common fields
  // ==========================================================================
  assign state = entry[ENTRY_STATE+:ENTRY_STATE_W];
  assign tag   = entry[ENTRY_TAG+:TAG_W];

  // A poisoned way names no line and no holder
  wire                    valid_entry = (state == DS_S) || (state == DS_E);

  // Cores with a transaction open in any epoch
  reg     [NUM_CORES-1:0] active;
  integer                 core;
  always @(*) begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      active[core] = |live_map[core*4+:4];
    end
  end

  generate
    if (SHARER_FMT == 0) begin : g_ptr

      // ======================================================================
      // Pointers and coarse vector
      // ======================================================================
      wire coarse = entry[F0_COARSE];
      wire [ENTRY_GROUPS-1:0] groups = entry[F0_SHARERS+:ENTRY_GROUPS];
      wire [ENTRY_PTRS-1:0] ptr_valid = coarse ? {ENTRY_PTRS{1'b0}} : entry[F0_PVALID+:ENTRY_PTRS];
      wire [ENTRY_PTRS-1:0] spec_rd = entry[F0_SPEC_RD+:ENTRY_PTRS];
      wire [2*ENTRY_PTRS-1:0] epoch = entry[F0_EPOCH+:2*ENTRY_PTRS];
      wire spec_wr = entry[F0_SPEC_WR];
      wire overflow = entry[F0_OVF];
      reg [CORE_W-1:0] ptr[0:ENTRY_PTRS-1];
      reg [ENTRY_PTRS-1:0] ptr_live;
      reg [ENTRY_PTRS-1:0] req_match;
      // Bits above the sixteen groups are zero after the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CORE_W+3:0] req_group = {4'd0, req_core} >> ENTRY_GROUP_SH;
      /* verilator lint_on UNUSEDSIGNAL */
      reg names_req;
      integer k;

      always @(*) begin
        for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
          ptr[k]       = entry[F0_SHARERS+k*ENTRY_PTR_W+:CORE_W];
          ptr_live[k]  = live_map[{ptr[k], epoch[2*k+:2]}];
          req_match[k] = (ptr[k] == req_core);
        end

        // Holder vector
        holders = {NUM_CORES{1'b0}};
        for (core = 0; core < NUM_CORES; core = core + 1) begin
          if (coarse) begin
            holders[core] = groups[core>>ENTRY_GROUP_SH];
          end else begin
            for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
              if (ptr_valid[k] && (ptr[k] == core[CORE_W-1:0])) begin
                holders[core] = 1'b1;
              end
            end
          end
        end
        if (!valid_entry) begin
          holders = {NUM_CORES{1'b0}};
        end
        owner = ptr[0];

        // Holder count for the victim choice, a coarse entry counting four
        if (!valid_entry) begin
          count = {CNT_W{1'b0}};
        end else if (coarse) begin
          count = SAT_COUNT[CNT_W-1:0];
        end else begin
          count = {{(CNT_W - 1) {1'b0}}, ptr_valid[0]} + {{(CNT_W - 1) {1'b0}}, ptr_valid[1]}
              + {{(CNT_W - 1) {1'b0}}, ptr_valid[2]};
        end

        // Speculative bits against the live map
        has_spec = valid_entry && ((|(spec_rd & ptr_valid)) || spec_wr);
        stale_ptr = spec_rd & ptr_valid & ~ptr_live & {ENTRY_PTRS{valid_entry}};
        stale_wr = valid_entry && spec_wr && !(ptr_valid[0] && ptr_live[0]);
        live_spec = valid_entry && ((|(spec_rd & ptr_valid & ptr_live))
            || (spec_wr && ptr_valid[0] && ptr_live[0])
            || (overflow && (|(holders & active))));

        // Live pointers and the requester's own bits
        spec_live = spec_rd & ptr_valid & ptr_live & {ENTRY_PTRS{valid_entry}};
        wr_live = valid_entry && spec_wr && ptr_valid[0] && ptr_live[0];
        wr_dead = stale_wr && ptr_valid[0] && dead_map[{ptr[0], epoch[1:0]}];
        own_exact = (wr_live && req_match[0]) || (|(spec_live & req_match));
        // The requester is named by a pointer or by its coarse group
        names_req = coarse ? groups[req_group[3:0]] : (|(ptr_valid & req_match));
        own_live = own_exact || (overflow && valid_entry && names_req && (|req_live));
      end

    end else begin : g_vector

      // ======================================================================
      // Exact vector and speculative pointers
      // ======================================================================
      wire    [  NUM_CORES-1:0] vector = entry[F1_VECTOR+:NUM_CORES];
      wire                      spec_wr = entry[F1_SPEC_WR];
      wire                      overflow = entry[F1_OVF];
      reg     [     CORE_W-1:0] sptr_core                            [0:ENTRY_SPTRS-1];
      reg     [ENTRY_SPTRS-1:0] sptr_valid;
      reg     [            1:0] sptr_epoch                           [0:ENTRY_SPTRS-1];
      reg     [ENTRY_SPTRS-1:0] sptr_live;
      integer                   k;

      always @(*) begin
        for (k = 0; k < ENTRY_SPTRS; k = k + 1) begin
          sptr_core[k]  = entry[F1_SPTR+k*ENTRY_SPTR_W+:CORE_W];
          sptr_valid[k] = entry[F1_SPTR+k*ENTRY_SPTR_W+CORE_W];
          sptr_epoch[k] = entry[F1_SPTR+k*ENTRY_SPTR_W+CORE_W+1+:2];
          sptr_live[k]  = live_map[{sptr_core[k], sptr_epoch[k]}];
        end

        // Holder vector, owner and count
        holders = valid_entry ? vector : {NUM_CORES{1'b0}};
        owner   = {CORE_W{1'b0}};
        count   = {CNT_W{1'b0}};
        for (core = 0; core < NUM_CORES; core = core + 1) begin
          if (holders[core]) begin
            owner = owner | core[CORE_W-1:0];
          end
          count = count + {{(CNT_W - 1) {1'b0}}, holders[core]};
        end
        if (count > SAT_COUNT[CNT_W-1:0]) begin
          count = SAT_COUNT[CNT_W-1:0];
        end

        // Speculative bits against the live map
        has_spec = valid_entry && ((|sptr_valid) || spec_wr);
        stale_ptr = {1'b0, sptr_valid & ~sptr_live & {ENTRY_SPTRS{valid_entry}}};
        stale_wr = valid_entry && spec_wr && !(sptr_valid[0] && sptr_live[0]);
        live_spec = valid_entry && ((|(sptr_valid & sptr_live))
            || (overflow && (|(holders & active))));

        // Live pointers and the requester's own bits
        spec_live = {1'b0, sptr_valid & sptr_live & {ENTRY_SPTRS{valid_entry}}};
        wr_live = valid_entry && spec_wr && sptr_valid[0] && sptr_live[0];
        wr_dead = stale_wr && sptr_valid[0] && dead_map[{sptr_core[0], sptr_epoch[0]}];
        own_exact = 1'b0;
        for (k = 0; k < ENTRY_SPTRS; k = k + 1) begin
          if (spec_live[k] && (sptr_core[k] == req_core)) begin
            own_exact = 1'b1;
          end
        end
        own_live = own_exact || (overflow && valid_entry && vector[req_core] && (|req_live));
      end

    end
  endgenerate

endmodule
