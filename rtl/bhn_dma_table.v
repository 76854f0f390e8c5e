// ============================================================================
// bhn_dma_table.v : DMA transaction entries and their line buffers
// ============================================================================
`include "bhn_defs.vh"

module bhn_dma_table #(
    parameter DMA_ENTRIES = 4,
    parameter DMA_W       = (DMA_ENTRIES > 1) ? $clog2(DMA_ENTRIES) : 1
) (
    input wire clk,
    input wire rst_n,

    // Write address taken
    input wire                     aw_alloc_valid,
    input wire [        DMA_W-1:0] aw_alloc_entry,
    input wire [`BHN_AXI_ID_W-1:0] aw_alloc_id,
    input wire [  `BHN_ADDR_W-1:0] aw_alloc_addr,
    input wire [              7:0] aw_alloc_len,
    input wire [              2:0] aw_alloc_size,
    input wire [              1:0] aw_alloc_resp,
    input wire                     aw_alloc_placed,

    // Read address taken
    input wire                     ar_alloc_valid,
    input wire [        DMA_W-1:0] ar_alloc_entry,
    input wire [`BHN_AXI_ID_W-1:0] ar_alloc_id,
    input wire [  `BHN_ADDR_W-1:0] ar_alloc_addr,
    input wire [              7:0] ar_alloc_len,
    input wire [              2:0] ar_alloc_size,
    input wire [              1:0] ar_alloc_resp,

    // Write beats, and the last beat of a write that takes no place
    input wire                     w_valid,
    input wire [        DMA_W-1:0] w_entry,
    input wire                     w_half,
    input wire [  `BHN_BEAT_W-1:0] w_data,
    input wire [`BHN_BEAT_W/8-1:0] w_strb,
    input wire                     w_done_valid,
    input wire [        DMA_W-1:0] w_done_entry,

    // Home node
    input wire                   dma_rd_valid,
    input wire [      DMA_W-1:0] dma_rd_entry,
    input wire                   dma_rd_beat,
    input wire [`BHN_BEAT_W-1:0] dma_rd_data,
    input wire                   dma_end_valid,
    input wire [      DMA_W-1:0] dma_end_entry,
    input wire                   dma_end_err,

    // Entries whose last response was taken
    input wire [DMA_ENTRIES-1:0] free_vec,

    // Entry state
    output wire [              DMA_ENTRIES-1:0] valid,
    output wire [              DMA_ENTRIES-1:0] write,
    output wire [              DMA_ENTRIES-1:0] placed,
    output wire [              DMA_ENTRIES-1:0] done,
    output wire [DMA_ENTRIES*`BHN_AXI_ID_W-1:0] id,
    output wire [  DMA_ENTRIES*`BHN_ADDR_W-1:0] addr,
    output wire [            DMA_ENTRIES*8-1:0] len,
    output wire [            DMA_ENTRIES*3-1:0] size,
    output wire [            DMA_ENTRIES*2-1:0] resp,
    output wire [          DMA_ENTRIES*512-1:0] line_data,
    output wire [           DMA_ENTRIES*64-1:0] line_strb
);

  localparam ID_W = `BHN_AXI_ID_W;
  localparam ADDR_W = `BHN_ADDR_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam BEAT_BYTES = `BHN_BEAT_W / 8;
  localparam LINE_BYTES = 2 * BEAT_BYTES;

  // ==========================================================================
  // Write beat placed in its half of the line
  // ==========================================================================
  wire [  LINE_BYTES-1:0] w_line_strb = w_half ? {w_strb, {BEAT_BYTES{1'b0}}} :
                                                 {{BEAT_BYTES{1'b0}}, w_strb};
  wire [2*BEAT_W-1:0] w_line_data = {w_data, w_data};

  // ==========================================================================
  // Entries
  // ==========================================================================
  genvar e;
  generate
    for (e = 0; e < DMA_ENTRIES; e = e + 1) begin : g_entry
      localparam [DMA_W-1:0] INDEX = e;

      reg                      valid_reg;
      reg                      done_reg;
      reg                      write_reg;
      reg                      placed_reg;
      reg     [      ID_W-1:0] id_reg;
      reg     [    ADDR_W-1:0] addr_reg;
      reg     [           7:0] len_reg;
      reg     [           2:0] size_reg;
      reg     [           1:0] resp_reg;
      reg     [  2*BEAT_W-1:0] data_reg;
      reg     [LINE_BYTES-1:0] strb_reg;

      wire                     aw_here = aw_alloc_valid && (aw_alloc_entry == INDEX);
      wire                     ar_here = ar_alloc_valid && (ar_alloc_entry == INDEX);
      wire                     w_here = w_valid && (w_entry == INDEX);
      wire                     w_done_here = w_done_valid && (w_done_entry == INDEX);
      wire                     rd_here = dma_rd_valid && (dma_rd_entry == INDEX);
      wire                     end_here = dma_end_valid && (dma_end_entry == INDEX);

      integer                  byte_index;

      // Status
      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
          done_reg  <= 1'b0;
        end else if (aw_here) begin
          valid_reg <= 1'b1;
          done_reg  <= 1'b0;
        end else if (ar_here) begin
          valid_reg <= 1'b1;
          done_reg  <= (ar_alloc_resp != `BHN_AXI_OKAY);
        end else begin
          if (free_vec[e]) begin
            valid_reg <= 1'b0;
          end
          if (w_done_here || end_here) begin
            done_reg <= 1'b1;
          end
        end
      end

      // Transaction fields
      always @(posedge clk) begin
        if (aw_here) begin
          write_reg  <= 1'b1;
          placed_reg <= aw_alloc_placed;
          id_reg     <= aw_alloc_id;
          addr_reg   <= aw_alloc_addr;
          len_reg    <= aw_alloc_len;
          size_reg   <= aw_alloc_size;
          resp_reg   <= aw_alloc_resp;
        end else if (ar_here) begin
          write_reg  <= 1'b0;
          placed_reg <= (ar_alloc_resp == `BHN_AXI_OKAY);
          id_reg     <= ar_alloc_id;
          addr_reg   <= ar_alloc_addr;
          len_reg    <= ar_alloc_len;
          size_reg   <= ar_alloc_size;
          resp_reg   <= ar_alloc_resp;
        end else if (end_here && dma_end_err) begin
          resp_reg <= `BHN_AXI_SLVERR;
        end
      end

      // Byte strobes, cleared for each new write
      always @(posedge clk) begin
        if (aw_here) begin
          strb_reg <= {LINE_BYTES{1'b0}};
        end else if (w_here) begin
          strb_reg <= strb_reg | w_line_strb;
        end
      end

      // Line data from write beats or from the home node
      always @(posedge clk) begin
        for (byte_index = 0; byte_index < LINE_BYTES; byte_index = byte_index + 1) begin
          if (w_here && w_line_strb[byte_index]) begin
            data_reg[8*byte_index+:8] <= w_line_data[8*byte_index+:8];
          end
        end
        if (rd_here && !dma_rd_beat) begin
          data_reg[0+:BEAT_W] <= dma_rd_data;
        end
        if (rd_here && dma_rd_beat) begin
          data_reg[BEAT_W+:BEAT_W] <= dma_rd_data;
        end
      end

      assign valid[e] = valid_reg;
      assign done[e] = done_reg;
      assign write[e] = write_reg;
      assign placed[e] = placed_reg;
      assign id[ID_W*e+:ID_W] = id_reg;
      assign addr[ADDR_W*e+:ADDR_W] = addr_reg;
      assign len[8*e+:8] = len_reg;
      assign size[3*e+:3] = size_reg;
      assign resp[2*e+:2] = resp_reg;
      assign line_data[2*BEAT_W*e+:2*BEAT_W] = data_reg;
      assign line_strb[LINE_BYTES*e+:LINE_BYTES] = strb_reg;
    end
  endgenerate

endmodule
