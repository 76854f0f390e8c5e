// ============================================================================
// bhn_dir_resolve.v : stale speculative bits removed from one way
// ============================================================================
module bhn_dir_resolve #(
    parameter NUM_CORES  = 64,
    parameter SHARER_FMT = 0,
    parameter TAG_W      = 28,
    parameter SLOT_W     = 64
) (
    input  wire [SLOT_W-1:0] entry_in,
    input  wire [       2:0] stale_ptr,
    input  wire              stale_wr,
    input  wire              wr_dead,
    output reg  [SLOT_W-1:0] entry_out,
    output reg               has_spec
);

  // ==========================================================================
  // Entry layout
  // ==========================================================================
  `include "bhn_dir_entry.vh"

  localparam CORE_W = $clog2(NUM_CORES);

  // A poisoned slot stays as it is until a flush clears it
  wire    poisoned = (entry_in[ENTRY_STATE+:ENTRY_STATE_W] == DS_POISON);

  integer k;

  generate
    if (SHARER_FMT == 0) begin : g_ptr

      // ======================================================================
      // Reader bits and epochs per pointer
      // ======================================================================
      always @(*) begin
        entry_out = entry_in;
        for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
          if (stale_ptr[k]) begin
            entry_out[F0_SPEC_RD+k]    = 1'b0;
            entry_out[F0_EPOCH+2*k+:2] = 2'b00;
          end
        end

        if (stale_wr) begin
          entry_out[F0_SPEC_WR] = 1'b0;
        end

        // The dead writer was the only holder of an E entry
        if (wr_dead) begin
          entry_out = {SLOT_W{1'b0}};
        end

        if (poisoned) begin
          entry_out = entry_in;
        end

        has_spec = (|(entry_out[F0_SPEC_RD+:ENTRY_PTRS] & entry_out[F0_PVALID+:ENTRY_PTRS]))
            || entry_out[F0_SPEC_WR];
      end

    end else begin : g_vector

      // ======================================================================
      // Speculative pointers
      // ======================================================================
      always @(*) begin
        entry_out = entry_in;
        for (k = 0; k < ENTRY_SPTRS; k = k + 1) begin
          if (stale_ptr[k]) begin
            entry_out[F1_SPTR+k*ENTRY_SPTR_W+:ENTRY_SPTR_W] = {ENTRY_SPTR_W{1'b0}};
          end
        end

        if (stale_wr) begin
          entry_out[F1_SPEC_WR] = 1'b0;
        end

        // The dead writer was the only holder of an E entry
        if (wr_dead) begin
          entry_out = {SLOT_W{1'b0}};
        end

        if (poisoned) begin
          entry_out = entry_in;
        end

        has_spec = entry_out[F1_SPTR+CORE_W] || entry_out[F1_SPTR+ENTRY_SPTR_W+CORE_W]
            || entry_out[F1_SPEC_WR];
      end

    end
  endgenerate

endmodule
