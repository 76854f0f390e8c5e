// ============================================================================
// bhn_dir_vectors.v : holder and live speculation vectors of one entry
// ============================================================================
`include "bhn_defs.vh"

module bhn_dir_vectors #(
    parameter NUM_CORES  = 64,
    parameter SHARER_FMT = 0,
    parameter TAG_W      = 28,
    parameter SLOT_W     = 64
) (
    input  wire [           SLOT_W-1:0] entry,
    input  wire [                  2:0] spec_live,
    input  wire                         wr_live,
    input  wire [        NUM_CORES-1:0] active,
    output wire [     `BHN_STATE_W-1:0] state,
    output wire                         coarse,
    output wire                         overflow,
    output reg  [        NUM_CORES-1:0] holders,
    output reg  [$clog2(NUM_CORES)-1:0] owner,
    output reg  [        NUM_CORES-1:0] readers,
    output reg  [        NUM_CORES-1:0] writer,
    output wire [        NUM_CORES-1:0] ovf_active
);

  // ==========================================================================
  // Entry layout
  // ==========================================================================
  `include "bhn_dir_entry.vh"

  localparam CORE_W = $clog2(NUM_CORES);

  assign state = entry[ENTRY_STATE+:ENTRY_STATE_W];

  // A poisoned way names no line and no holder
  wire valid_entry = (state == DS_S) || (state == DS_E);

  integer core;
  integer k;

  generate
    if (SHARER_FMT == 0) begin : g_ptr

      // ======================================================================
      // Pointers and coarse vector
      // ======================================================================
      wire [ENTRY_GROUPS-1:0] groups = entry[F0_SHARERS+:ENTRY_GROUPS];
      reg  [      CORE_W-1:0] ptr                                      [0:ENTRY_PTRS-1];
      reg  [  ENTRY_PTRS-1:0] ptr_valid;

      assign coarse   = valid_entry && entry[F0_COARSE];
      assign overflow = valid_entry && entry[F0_OVF];

      always @(*) begin
        for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
          ptr[k]       = entry[F0_SHARERS+k*ENTRY_PTR_W+:CORE_W];
          ptr_valid[k] = valid_entry && !coarse && entry[F0_PVALID+k];
        end
        holders = {NUM_CORES{1'b0}};
        readers = {NUM_CORES{1'b0}};
        writer  = {NUM_CORES{1'b0}};
        for (core = 0; core < NUM_CORES; core = core + 1) begin
          if (coarse) begin
            holders[core] = groups[core>>ENTRY_GROUP_SH];
          end
          for (k = 0; k < ENTRY_PTRS; k = k + 1) begin
            if (ptr[k] == core[CORE_W-1:0]) begin
              holders[core] = holders[core] || ptr_valid[k];
              readers[core] = readers[core] || spec_live[k];
            end
          end
          writer[core] = wr_live && (ptr[0] == core[CORE_W-1:0]);
        end
        owner = ptr[0];
      end

    end else begin : g_vector

      // ======================================================================
      // Exact vector and speculative pointers
      // ======================================================================
      reg [CORE_W-1:0] sptr_core[0:ENTRY_SPTRS-1];

      assign coarse   = 1'b0;
      assign overflow = valid_entry && entry[F1_OVF];

      always @(*) begin
        for (k = 0; k < ENTRY_SPTRS; k = k + 1) begin
          sptr_core[k] = entry[F1_SPTR+k*ENTRY_SPTR_W+:CORE_W];
        end
        holders = valid_entry ? entry[F1_VECTOR+:NUM_CORES] : {NUM_CORES{1'b0}};
        readers = {NUM_CORES{1'b0}};
        writer  = {NUM_CORES{1'b0}};
        owner   = {CORE_W{1'b0}};
        for (core = 0; core < NUM_CORES; core = core + 1) begin
          if (holders[core]) begin
            owner = owner | core[CORE_W-1:0];
          end
          for (k = 0; k < ENTRY_SPTRS; k = k + 1) begin
            if (sptr_core[k] == core[CORE_W-1:0]) begin
              readers[core] = readers[core] || spec_live[k];
            end
          end
          writer[core] = wr_live && (sptr_core[0] == core[CORE_W-1:0]);
        end
      end

    end
  endgenerate

  // Under overflow every holder with a live transaction counts as a reader
  assign ovf_active = overflow ? (holders & active) : {NUM_CORES{1'b0}};

endmodule
