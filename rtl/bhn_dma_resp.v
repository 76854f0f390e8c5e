// ============================================================================
// bhn_dma_resp.v : DMA response order and AXI B and R channels
// ============================================================================
`include "bhn_defs.vh"

module bhn_dma_resp #(
    parameter DMA_ENTRIES = 4,
    parameter DMA_W       = (DMA_ENTRIES > 1) ? $clog2(DMA_ENTRIES) : 1
) (
    input wire clk,
    input wire rst_n,

    // Transactions taken
    input wire                     aw_alloc_valid,
    input wire [        DMA_W-1:0] aw_alloc_entry,
    input wire [`BHN_AXI_ID_W-1:0] aw_alloc_id,
    input wire                     ar_alloc_valid,
    input wire [        DMA_W-1:0] ar_alloc_entry,
    input wire [`BHN_AXI_ID_W-1:0] ar_alloc_id,

    // Entry state
    input wire [              DMA_ENTRIES-1:0] valid,
    input wire [              DMA_ENTRIES-1:0] write,
    input wire [              DMA_ENTRIES-1:0] done,
    input wire [DMA_ENTRIES*`BHN_AXI_ID_W-1:0] id,
    input wire [  DMA_ENTRIES*`BHN_ADDR_W-1:0] addr,
    input wire [            DMA_ENTRIES*8-1:0] len,
    input wire [            DMA_ENTRIES*3-1:0] size,
    input wire [            DMA_ENTRIES*2-1:0] resp,
    input wire [DMA_ENTRIES*2*`BHN_BEAT_W-1:0] line_data,

    // Entries whose last response was taken
    output wire [DMA_ENTRIES-1:0] free_vec,

    // AXI4 write response
    output wire [`BHN_AXI_ID_W-1:0] s_axi_bid,
    output wire [              1:0] s_axi_bresp,
    output wire                     s_axi_bvalid,
    input  wire                     s_axi_bready,

    // AXI4 read data
    output wire [`BHN_AXI_ID_W-1:0] s_axi_rid,
    output wire [  `BHN_BEAT_W-1:0] s_axi_rdata,
    output wire [              1:0] s_axi_rresp,
    output wire                     s_axi_rlast,
    output wire                     s_axi_rvalid,
    input  wire                     s_axi_rready
);

  localparam ID_W = `BHN_AXI_ID_W;
  localparam ADDR_W = `BHN_ADDR_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam N = DMA_ENTRIES;
  localparam [DMA_W-1:0] INDEX_ZERO = {DMA_W{1'b0}};

  `include "bhn_dma_addr.vh"

  // ==========================================================================
  // Round-robin pick, first candidate after the last one served
  // ==========================================================================
  function automatic [DMA_W:0] round_robin;
    input [N-1:0] candidates;
    input [DMA_W-1:0] last;
    integer k;
    integer last_index;
    reg found_after;
    reg found_any;
    reg [DMA_W-1:0] pick_after;
    reg [DMA_W-1:0] pick_any;
    begin
      last_index  = {{(32 - DMA_W) {1'b0}}, last};
      found_after = 1'b0;
      found_any   = 1'b0;
      pick_after  = INDEX_ZERO;
      pick_any    = INDEX_ZERO;
      for (k = N - 1; k >= 0; k = k - 1) begin
        if (candidates[k]) begin
          found_any = 1'b1;
          pick_any  = k[DMA_W-1:0];
          if (k > last_index) begin
            found_after = 1'b1;
            pick_after  = k[DMA_W-1:0];
          end
        end
      end
      round_robin = {found_any, found_after ? pick_after : pick_any};
    end
  endfunction

  // ==========================================================================
  // Order of each ID and direction
  // ==========================================================================
  // block_reg[N*i+j] holds entry i behind the older entry j of its ID and
  // direction. The bit clears once j has been picked, because B and R each
  // pass through one output register in pick order.
  reg     [N*N-1:0] block_reg;
  reg     [N*N-1:0] block_next;
  reg     [  N-1:0] serving_reg;
  reg     [  N-1:0] eligible;
  wire    [  N-1:0] picked_now;

  integer           i;
  integer           j;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      eligible[i] = valid[i] && done[i] && !serving_reg[i] && !(|block_reg[N*i+:N]);
    end
  end

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        if (aw_alloc_valid && (aw_alloc_entry == i[DMA_W-1:0])) begin
          block_next[N*i+j] = valid[j] && write[j] && !serving_reg[j] && !picked_now[j] &&
                              (id[ID_W*j+:ID_W] == aw_alloc_id);
        end else if (ar_alloc_valid && (ar_alloc_entry == i[DMA_W-1:0])) begin
          block_next[N*i+j] = valid[j] && !write[j] && !serving_reg[j] && !picked_now[j] &&
                              (id[ID_W*j+:ID_W] == ar_alloc_id);
        end else begin
          block_next[N*i+j] = block_reg[N*i+j] && !picked_now[j];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      block_reg   <= {(N * N) {1'b0}};
      serving_reg <= {N{1'b0}};
    end else begin
      block_reg   <= block_next;
      serving_reg <= (serving_reg | picked_now) & ~free_vec;
    end
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================
  reg              bvalid_reg;
  reg  [ ID_W-1:0] bid_reg;
  reg  [      1:0] bresp_reg;
  reg  [DMA_W-1:0] b_entry_reg;
  reg  [DMA_W-1:0] b_last_reg;

  wire [  DMA_W:0] b_choice = round_robin(eligible & write, b_last_reg);
  wire             b_found = b_choice[DMA_W];
  wire [DMA_W-1:0] b_pick_entry = b_choice[DMA_W-1:0];
  wire             b_slot_free = !bvalid_reg || s_axi_bready;
  wire             b_pick = b_slot_free && b_found;

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid_reg <= 1'b0;
      b_last_reg <= INDEX_ZERO;
    end else if (b_slot_free) begin
      bvalid_reg <= b_found;
      if (b_found) begin
        b_last_reg <= b_pick_entry;
      end
    end
  end

  always @(posedge clk) begin
    if (b_pick) begin
      bid_reg     <= id[ID_W*b_pick_entry+:ID_W];
      bresp_reg   <= resp[2*b_pick_entry+:2];
      b_entry_reg <= b_pick_entry;
    end
  end

  assign s_axi_bid    = bid_reg;
  assign s_axi_bresp  = bresp_reg;
  assign s_axi_bvalid = bvalid_reg;

  // ==========================================================================
  // Read bursts
  // ==========================================================================
  reg               r_busy_reg;
  reg  [ DMA_W-1:0] r_entry_reg;
  reg  [       7:0] r_beat_reg;
  reg  [       5:0] r_offset_reg;
  reg  [ DMA_W-1:0] r_last_reg;
  reg  [       1:0] r_count_reg;
  reg               r_write_slot_reg;
  reg               r_read_slot_reg;
  reg  [  ID_W-1:0] rid_reg          [0:1];
  reg  [BEAT_W-1:0] rdata_reg        [0:1];
  reg  [       1:0] rresp_reg        [0:1];
  reg               rlast_reg        [0:1];
  reg  [ DMA_W-1:0] r_out_entry_reg  [0:1];
  wire [   DMA_W:0] r_choice;
  wire              r_found;
  wire [ DMA_W-1:0] r_pick_entry;

  assign r_choice     = round_robin(eligible & ~write, r_last_reg);
  assign r_found      = r_choice[DMA_W];
  assign r_pick_entry = r_choice[DMA_W-1:0];

  // Beat k reads the half of the line holding Aligned(start) + k * 2^size.
  // That offset is kept in a register, set to Aligned(start) at the pick and
  // stepped by 2^size with each beat, so the data select waits for no add.
  wire [       2:0] r_size = size[3*r_entry_reg+:3];
  wire [       2:0] r_pick_size = size[3*r_pick_entry+:3];
  wire [       5:0] r_pick_start = addr[ADDR_W*r_pick_entry+:6];
  wire [       5:0] r_pick_aligned = bhn_dma_aligned(r_pick_start, r_pick_size);
  wire [       1:0] r_resp = resp[2*r_entry_reg+:2];
  wire              r_last_beat = (r_beat_reg == len[8*r_entry_reg+:8]);
  wire [BEAT_W-1:0] r_half_data;

  assign r_half_data = line_data[2*BEAT_W*r_entry_reg+BEAT_W*r_offset_reg[5]+:BEAT_W];

  // RREADY arrives late, so beats go through two output slots and a beat is
  // loaded whenever a slot was free at the start of the cycle.
  wire r_load = r_busy_reg && (r_count_reg != 2'd2);
  wire r_pop = (r_count_reg != 2'd0) && s_axi_rready;
  wire r_pick = r_found && (!r_busy_reg || (r_load && r_last_beat));

  always @(posedge clk) begin
    if (!rst_n) begin
      r_busy_reg <= 1'b0;
      r_last_reg <= INDEX_ZERO;
    end else if (r_pick) begin
      r_busy_reg <= 1'b1;
      r_last_reg <= r_pick_entry;
    end else if (r_load && r_last_beat) begin
      r_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (r_pick) begin
      r_entry_reg <= r_pick_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_beat_reg   <= 8'd0;
      r_offset_reg <= 6'd0;
    end else if (r_pick) begin
      r_beat_reg   <= 8'd0;
      r_offset_reg <= r_pick_aligned;
    end else if (r_load) begin
      r_beat_reg   <= r_beat_reg + 8'd1;
      r_offset_reg <= r_offset_reg + (6'd1 << r_size);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_count_reg      <= 2'd0;
      r_write_slot_reg <= 1'b0;
      r_read_slot_reg  <= 1'b0;
    end else begin
      r_count_reg <= r_count_reg + {1'b0, r_load} - {1'b0, r_pop};
      if (r_load) begin
        r_write_slot_reg <= !r_write_slot_reg;
      end
      if (r_pop) begin
        r_read_slot_reg <= !r_read_slot_reg;
      end
    end
  end

  // Error answers carry zero data
  always @(posedge clk) begin
    if (r_load) begin
      rid_reg[r_write_slot_reg]         <= id[ID_W*r_entry_reg+:ID_W];
      rdata_reg[r_write_slot_reg]       <= (r_resp == `BHN_AXI_OKAY) ? r_half_data : {BEAT_W{1'b0}};
      rresp_reg[r_write_slot_reg]       <= r_resp;
      rlast_reg[r_write_slot_reg]       <= r_last_beat;
      r_out_entry_reg[r_write_slot_reg] <= r_entry_reg;
    end
  end

  wire [DMA_W-1:0] r_out_entry = r_out_entry_reg[r_read_slot_reg];

  assign s_axi_rid    = rid_reg[r_read_slot_reg];
  assign s_axi_rdata  = rdata_reg[r_read_slot_reg];
  assign s_axi_rresp  = rresp_reg[r_read_slot_reg];
  assign s_axi_rlast  = rlast_reg[r_read_slot_reg];
  assign s_axi_rvalid = (r_count_reg != 2'd0);

  // ==========================================================================
  // Picks and frees
  // ==========================================================================
  genvar e;
  generate
    for (e = 0; e < N; e = e + 1) begin : g_free
      localparam [DMA_W-1:0] INDEX = e;
      assign picked_now[e] = (b_pick && (b_pick_entry == INDEX)) ||
                             (r_pick && (r_pick_entry == INDEX));
      assign free_vec[e] = (bvalid_reg && s_axi_bready && (b_entry_reg == INDEX)) ||
                           (r_pop && s_axi_rlast && (r_out_entry == INDEX));
    end
  endgenerate

endmodule
