// ============================================================================
// bhn_sharer_enc.v : next directory entry from holder update
// ============================================================================
`include "bhn_defs.vh"

module bhn_sharer_enc #(
    parameter NUM_CORES  = 64,
    parameter SHARER_FMT = 0,
    parameter TAG_W      = 28,
    parameter SLOT_W     = 64
) (
    input  wire [           SLOT_W-1:0] entry_in,
    input  wire [                  2:0] op,
    input  wire [$clog2(NUM_CORES)-1:0] core,
    input  wire [            TAG_W-1:0] tag_in,
    input  wire [                  2:0] stale_ptr,
    input  wire                         stale_wr,
    input  wire                         spec_rd_set,
    input  wire                         spec_wr_set,
    input  wire [                  1:0] spec_epoch,
    output reg  [           SLOT_W-1:0] entry_out,
    output reg                          has_spec,
    output reg                          overflow_new
);

  // ==========================================================================
  // Operations and entry layout
  // ==========================================================================
  `include "bhn_dir_entry.vh"

  localparam CORE_W = $clog2(NUM_CORES);

  wire [ENTRY_STATE_W-1:0] state = entry_in[ENTRY_STATE+:ENTRY_STATE_W];

  // A poisoned slot stays as it is until a flush clears it
  wire poisoned = (state == DS_POISON);

  // Coarse group bit of a core
  function [ENTRY_GROUPS-1:0] group_bit;
    input [CORE_W-1:0] member;
    // Bits above the sixteen groups are zero after the shift
    /* verilator lint_off UNUSEDSIGNAL */
    reg [CORE_W+3:0] group;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      group     = {4'd0, member} >> ENTRY_GROUP_SH;
      group_bit = {{(ENTRY_GROUPS - 1) {1'b0}}, 1'b1} << group[3:0];
    end
  endfunction

  generate
    if (SHARER_FMT == 0) begin : g_ptr

      // ======================================================================
      // Pointers and coarse vector
      // ======================================================================
      reg     [ENTRY_GROUPS-1:0] groups;
      reg     [      CORE_W-1:0] ptr        [0:ENTRY_PTRS-1];
      reg     [  ENTRY_PTRS-1:0] ptr_valid;
      reg     [  ENTRY_PTRS-1:0] spec_rd;
      reg     [2*ENTRY_PTRS-1:0] epoch;
      reg                        coarse;
      reg                        spec_wr;
      reg                        overflow;
      reg     [  ENTRY_PTRS-1:0] match;
      reg     [  ENTRY_PTRS-1:0] free_first;
      reg     [  ENTRY_PTRS-1:0] fill;
      reg                        own_rd;
      reg     [             1:0] own_epoch;
      reg                        keep_wr;
      integer                    k;

      always @(*) begin
        coarse   = entry_in[F0_COARSE];
        groups   = entry_in[F0_SHARERS+:ENTRY_GROUPS];
        spec_wr  = entry_in[F0_SPEC_WR] && !stale_wr;
        overflow = entry_in[F0_OVF];
        for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
          ptr[k]        = entry_in[F0_SHARERS+k*ENTRY_PTR_W+:CORE_W];
          ptr_valid[k]  = entry_in[F0_PVALID+k] && !coarse;
          spec_rd[k]    = entry_in[F0_SPEC_RD+k] && !stale_ptr[k];
          epoch[2*k+:2] = stale_ptr[k] ? 2'b00 : entry_in[F0_EPOCH+2*k+:2];
          match[k]      = ptr_valid[k] && (ptr[k] == core);
        end
        free_first[0] = !ptr_valid[0];
        free_first[1] = ptr_valid[0] && !ptr_valid[1];
        free_first[2] = ptr_valid[0] && ptr_valid[1] && !ptr_valid[2];
        fill          = (match == {ENTRY_PTRS{1'b0}}) ? free_first : {ENTRY_PTRS{1'b0}};

        // Requester's own speculation survives a change of ownership
        own_rd        = 1'b0;
        own_epoch     = 2'b00;
        for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
          if (match[k] && spec_rd[k]) begin
            own_rd    = 1'b1;
            own_epoch = epoch[2*k+:2];
          end
        end
        keep_wr = (state == DS_E) && match[0] && spec_wr;
        if (keep_wr && !own_rd) begin
          own_epoch = epoch[1:0];
        end

        entry_out = {SLOT_W{1'b0}};
        case (op)

          // ------------------------------------------------------------------
          // Single owner
          // ------------------------------------------------------------------
          ENC_OWNER: begin
            entry_out[ENTRY_STATE+:ENTRY_STATE_W] = DS_E;
            entry_out[ENTRY_TAG+:TAG_W] = tag_in;
            entry_out[F0_SHARERS+:CORE_W] = core;
            entry_out[F0_PVALID] = 1'b1;
            entry_out[F0_SPEC_RD] = own_rd || spec_rd_set;
            entry_out[F0_EPOCH+:2] = (spec_rd_set || spec_wr_set) ? spec_epoch : own_epoch;
            entry_out[F0_SPEC_WR] = keep_wr || spec_wr_set;
          end

          // ------------------------------------------------------------------
          // Add a sharer
          // ------------------------------------------------------------------
          ENC_ADD: begin
            entry_out[ENTRY_TAG+:TAG_W]           = entry_in[ENTRY_TAG+:TAG_W];
            entry_out[ENTRY_STATE+:ENTRY_STATE_W] = DS_S;
            if (coarse) begin
              groups                              = groups | group_bit(core);
              entry_out[F0_COARSE]                = 1'b1;
              entry_out[F0_SHARERS+:ENTRY_GROUPS] = groups;
              entry_out[F0_OVF]                   = overflow || spec_rd_set;
            end else if ((|match) || (|free_first)) begin
              for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
                if (fill[k]) begin
                  ptr[k]        = core;
                  ptr_valid[k]  = 1'b1;
                  spec_rd[k]    = 1'b0;
                  epoch[2*k+:2] = 2'b00;
                end
                if ((match[k] || fill[k]) && spec_rd_set) begin
                  spec_rd[k]    = 1'b1;
                  epoch[2*k+:2] = spec_epoch;
                end
                if (ptr_valid[k]) begin
                  entry_out[F0_SHARERS+k*ENTRY_PTR_W+:CORE_W] = ptr[k];
                end
              end
              entry_out[F0_PVALID+:ENTRY_PTRS]  = ptr_valid;
              entry_out[F0_SPEC_RD+:ENTRY_PTRS] = spec_rd & ptr_valid;
              entry_out[F0_EPOCH+:2*ENTRY_PTRS] = epoch;
              entry_out[F0_SPEC_WR]             = spec_wr;
              entry_out[F0_OVF]                 = overflow;
            end else begin
              // The fourth distinct sharer folds every pointer into its group
              // bit, and pointer speculation that cannot be kept becomes
              // overflow.
              groups = {ENTRY_GROUPS{1'b0}};
              for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
                groups = groups | group_bit(ptr[k]);
              end
              groups = groups | group_bit(core);
              entry_out[F0_COARSE] = 1'b1;
              entry_out[F0_SHARERS+:ENTRY_GROUPS] = groups;
              entry_out[F0_OVF] = overflow || (|spec_rd) || spec_wr || spec_rd_set;
            end
          end

          // ------------------------------------------------------------------
          // Remove a sharer
          // ------------------------------------------------------------------
          ENC_REMOVE: begin
            entry_out[ENTRY_STATE+:ENTRY_STATE_W] = state;
            entry_out[ENTRY_TAG+:TAG_W]           = entry_in[ENTRY_TAG+:TAG_W];
            if (coarse) begin
              entry_out[F0_COARSE]                = 1'b1;
              entry_out[F0_SHARERS+:ENTRY_GROUPS] = groups;
              entry_out[F0_OVF]                   = overflow;
            end else if ((ptr_valid & ~match) != {ENTRY_PTRS{1'b0}}) begin
              for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
                if (ptr_valid[k] && !match[k]) begin
                  entry_out[F0_SHARERS+k*ENTRY_PTR_W+:CORE_W] = ptr[k];
                  entry_out[F0_PVALID+k]                      = 1'b1;
                  entry_out[F0_SPEC_RD+k]                     = spec_rd[k];
                  entry_out[F0_EPOCH+2*k+:2]                  = epoch[2*k+:2];
                end
              end
              entry_out[F0_SPEC_WR] = spec_wr && !match[0];
              entry_out[F0_OVF]     = overflow;
            end else begin
              entry_out = {SLOT_W{1'b0}};
            end
          end

          // ------------------------------------------------------------------
          // Invalid, and unchanged with stale bits cleared
          // ------------------------------------------------------------------
          ENC_CLEAR: begin
            entry_out = {SLOT_W{1'b0}};
          end

          default: begin
            // A requester already named registers its read in place
            if ((op == ENC_MARK) && spec_rd_set) begin
              for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
                if (match[k]) begin
                  spec_rd[k]    = 1'b1;
                  epoch[2*k+:2] = spec_epoch;
                end
              end
              overflow = overflow || coarse;
            end
            entry_out[ENTRY_STATE+:ENTRY_STATE_W] = state;
            entry_out[ENTRY_TAG+:TAG_W]           = entry_in[ENTRY_TAG+:TAG_W];
            entry_out[F0_COARSE]                  = coarse;
            if (coarse) begin
              entry_out[F0_SHARERS+:ENTRY_GROUPS] = groups;
            end else begin
              for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
                if (ptr_valid[k]) begin
                  entry_out[F0_SHARERS+k*ENTRY_PTR_W+:CORE_W] = ptr[k];
                end
              end
              entry_out[F0_PVALID+:ENTRY_PTRS]  = ptr_valid;
              entry_out[F0_SPEC_RD+:ENTRY_PTRS] = spec_rd & ptr_valid;
              entry_out[F0_EPOCH+:2*ENTRY_PTRS] = epoch;
            end
            entry_out[F0_SPEC_WR] = spec_wr;
            entry_out[F0_OVF]     = overflow;
            if (state == DS_I) begin
              entry_out = {SLOT_W{1'b0}};
            end
          end
        endcase

        if (poisoned) begin
          entry_out = entry_in;
        end

        has_spec = (|(entry_out[F0_SPEC_RD+:ENTRY_PTRS] & entry_out[F0_PVALID+:ENTRY_PTRS]))
            || entry_out[F0_SPEC_WR];
        overflow_new = entry_out[F0_OVF] && !entry_in[F0_OVF];
      end

    end else begin : g_vector

      // ======================================================================
      // Exact vector and speculative pointers
      // ======================================================================
      reg     [   NUM_CORES-1:0] vector;
      reg     [   NUM_CORES-1:0] core_bit;
      reg     [ENTRY_SPTR_W-1:0] sptr       [0:ENTRY_SPTRS-1];
      reg     [ ENTRY_SPTRS-1:0] match;
      reg     [ ENTRY_SPTRS-1:0] free_first;
      reg     [ENTRY_SPTR_W-1:0] own_sptr;
      reg                        spec_wr;
      reg                        overflow;
      reg                        keep_wr;
      integer                    k;

      always @(*) begin
        vector   = entry_in[F1_VECTOR+:NUM_CORES];
        core_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << core;
        spec_wr  = entry_in[F1_SPEC_WR] && !stale_wr;
        overflow = entry_in[F1_OVF];
        own_sptr = {ENTRY_SPTR_W{1'b0}};
        for (k = 0; k < ENTRY_SPTRS; k = k + 1) begin
          sptr[k]  = stale_ptr[k] ? {ENTRY_SPTR_W{1'b0}} : entry_in[F1_SPTR+k*ENTRY_SPTR_W+:ENTRY_SPTR_W];
          match[k] = sptr[k][CORE_W] && (sptr[k][CORE_W-1:0] == core);
          if (match[k]) begin
            own_sptr = sptr[k];
          end
        end
        free_first[0] = !sptr[0][CORE_W];
        free_first[1] = sptr[0][CORE_W] && !sptr[1][CORE_W];
        keep_wr       = (state == DS_E) && match[0] && spec_wr;

        entry_out     = {SLOT_W{1'b0}};
        case (op)

          // ------------------------------------------------------------------
          // Single owner
          // ------------------------------------------------------------------
          ENC_OWNER: begin
            entry_out[ENTRY_STATE+:ENTRY_STATE_W] = DS_E;
            entry_out[ENTRY_TAG+:TAG_W]           = tag_in;
            entry_out[F1_VECTOR+:NUM_CORES]       = core_bit;
            entry_out[F1_SPTR+:ENTRY_SPTR_W]      = own_sptr;
            if (spec_rd_set || spec_wr_set) begin
              entry_out[F1_SPTR+:ENTRY_SPTR_W] = {spec_epoch, 1'b1, core};
            end
            entry_out[F1_SPEC_WR] = keep_wr || spec_wr_set;
          end

          // ------------------------------------------------------------------
          // Add a sharer
          // ------------------------------------------------------------------
          ENC_ADD: begin
            entry_out[ENTRY_STATE+:ENTRY_STATE_W] = DS_S;
            entry_out[ENTRY_TAG+:TAG_W]           = entry_in[ENTRY_TAG+:TAG_W];
            entry_out[F1_VECTOR+:NUM_CORES]       = vector | core_bit;
            for (k = 0; k < ENTRY_SPTRS; k = k + 1) begin
              if (spec_rd_set && (match[k] || ((match == {ENTRY_SPTRS{1'b0}}) && free_first[k]))) begin
                sptr[k] = {spec_epoch, 1'b1, core};
              end
              entry_out[F1_SPTR+k*ENTRY_SPTR_W+:ENTRY_SPTR_W] = sptr[k];
            end
            entry_out[F1_SPEC_WR] = spec_wr;
            entry_out[F1_OVF] = overflow
                || (spec_rd_set && (match == {ENTRY_SPTRS{1'b0}}) && (free_first == {ENTRY_SPTRS{1'b0}}));
          end

          // ------------------------------------------------------------------
          // Remove a sharer
          // ------------------------------------------------------------------
          ENC_REMOVE: begin
            if ((vector & ~core_bit) != {NUM_CORES{1'b0}}) begin
              entry_out[ENTRY_STATE+:ENTRY_STATE_W] = state;
              entry_out[ENTRY_TAG+:TAG_W]           = entry_in[ENTRY_TAG+:TAG_W];
              entry_out[F1_VECTOR+:NUM_CORES]       = vector & ~core_bit;
              for (k = 0; k < ENTRY_SPTRS; k = k + 1) begin
                if (!match[k]) begin
                  entry_out[F1_SPTR+k*ENTRY_SPTR_W+:ENTRY_SPTR_W] = sptr[k];
                end
              end
              entry_out[F1_SPEC_WR] = spec_wr && !match[0];
              entry_out[F1_OVF]     = overflow;
            end
          end

          // ------------------------------------------------------------------
          // Invalid, and unchanged with stale bits cleared
          // ------------------------------------------------------------------
          ENC_CLEAR: begin
            entry_out = {SLOT_W{1'b0}};
          end

          default: begin
            if ((op == ENC_MARK) && spec_rd_set) begin
              for (k = 0; k < ENTRY_SPTRS; k = k + 1) begin
                if (match[k] || ((match == {ENTRY_SPTRS{1'b0}}) && free_first[k])) begin
                  sptr[k] = {spec_epoch, 1'b1, core};
                end
              end
              overflow = overflow || ((match == {ENTRY_SPTRS{1'b0}}) && (free_first == {ENTRY_SPTRS{1'b0}}));
            end
            if (state != DS_I) begin
              entry_out[ENTRY_STATE+:ENTRY_STATE_W] = state;
              entry_out[ENTRY_TAG+:TAG_W]           = entry_in[ENTRY_TAG+:TAG_W];
              entry_out[F1_VECTOR+:NUM_CORES]       = vector;
              for (k = 0; k < ENTRY_SPTRS; k = k + 1) begin
                entry_out[F1_SPTR+k*ENTRY_SPTR_W+:ENTRY_SPTR_W] = sptr[k];
              end
              entry_out[F1_SPEC_WR] = spec_wr;
              entry_out[F1_OVF]     = overflow;
            end
          end
        endcase

        if (poisoned) begin
          entry_out = entry_in;
        end

        has_spec = entry_out[F1_SPTR+CORE_W] || entry_out[F1_SPTR+ENTRY_SPTR_W+CORE_W]
            || entry_out[F1_SPEC_WR];
        overflow_new = entry_out[F1_OVF] && !entry_in[F1_OVF];
      end

    end
  endgenerate

endmodule
