// ============================================================================
// bhn_ram_sp.v : single-port RAM wrapper, macro tiles or flops
// ============================================================================
module bhn_ram_sp #(
    parameter DEPTH     = 256,
    parameter WIDTH     = 256,
    parameter TILE_BITS = 256
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam ADDR_W = $clog2(DEPTH);
  localparam USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
  localparam TILE_ROWS = 256;
  localparam TILE_AW = 8;
  localparam ROW_TILES = (DEPTH + TILE_ROWS - 1) / TILE_ROWS;
  localparam COL_TILES = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
  localparam SEL_N = 1 << SEL_W;
  localparam PAD_W = COL_TILES * TILE_BITS;
  localparam ROWS = 1 << ADDR_W;

  generate
    if ((TILE_BITS != 256) && (TILE_BITS != 32)) begin : g_tile_check
      bhn_ram_sp_tile_bits_unsupported u_tile_bits_check ();
    end

    if ((USE_MACRO != 0) && (TILE_BITS == 256)) begin : g_macro

      // ======================================================================
      // Address and data split
      // ======================================================================
      wire [TILE_AW-1:0] tile_addr;
      wire [  SEL_W-1:0] row_sel;
      wire [  PAD_W-1:0] wdata_pad;
      wire [  PAD_W-1:0] tile_rdata[0:SEL_N-1];
      wire [  PAD_W-1:0] rdata_pad;

      if (ROW_TILES > 1) begin : g_row_split
        assign tile_addr = addr[TILE_AW-1:0];
        assign row_sel   = addr[ADDR_W-1:TILE_AW];
      end else if (ADDR_W < TILE_AW) begin : g_row_short
        assign tile_addr = {{(TILE_AW - ADDR_W) {1'b0}}, addr};
        assign row_sel   = {SEL_W{1'b0}};
      end else begin : g_row_full
        assign tile_addr = addr;
        assign row_sel   = {SEL_W{1'b0}};
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign wdata_pad = wdata;
      end

      // ======================================================================
      // Macro tiles
      // ======================================================================
      genvar row, col;
      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row
        wire row_ce = ce && (row_sel == row);
        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_BITS+:TILE_BITS]),
              .rd_out (tile_rdata[row][col*TILE_BITS+:TILE_BITS])
          );
        end
      end

      // ======================================================================
      // Read select
      // ======================================================================
      // Select codes past the last row tile read zero, so every index of the
      // select is in range.
      for (row = ROW_TILES; row < SEL_N; row = row + 1) begin : g_row_none
        assign tile_rdata[row] = {PAD_W{1'b0}};
      end

      if (ROW_TILES > 1) begin : g_row_mux
        reg [SEL_W-1:0] row_sel_reg;

        always @(posedge clk) begin
          if (ce && !we) begin
            row_sel_reg <= row_sel;
          end
        end

        assign rdata_pad = tile_rdata[row_sel_reg];
      end else begin : g_row_one
        assign rdata_pad = tile_rdata[0];
      end

      assign rdata = rdata_pad[WIDTH-1:0];

      // The pad columns of the last tile are read and dropped, and a single
      // row tile leaves its select unused.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] unused_rdata = rdata_pad;
      wire [SEL_W-1:0] unused_row_sel = row_sel;
      /* verilator lint_on UNUSEDSIGNAL */

    end else if (USE_MACRO != 0) begin : g_macro32

      // ======================================================================
      // Address and data split
      // ======================================================================
      wire [TILE_AW-1:0] tile_addr;
      wire [  SEL_W-1:0] row_sel;
      wire [  PAD_W-1:0] wdata_pad;
      wire [  PAD_W-1:0] tile_rdata[0:SEL_N-1];
      wire [  PAD_W-1:0] rdata_pad;

      if (ROW_TILES > 1) begin : g_row_split
        assign tile_addr = addr[TILE_AW-1:0];
        assign row_sel   = addr[ADDR_W-1:TILE_AW];
      end else if (ADDR_W < TILE_AW) begin : g_row_short
        assign tile_addr = {{(TILE_AW - ADDR_W) {1'b0}}, addr};
        assign row_sel   = {SEL_W{1'b0}};
      end else begin : g_row_full
        assign tile_addr = addr;
        assign row_sel   = {SEL_W{1'b0}};
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign wdata_pad = wdata;
      end

      // ======================================================================
      // Macro tiles
      // ======================================================================
      genvar row, col;
      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row
        wire row_ce = ce && (row_sel == row);
        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col
          fakeram7_256x32 u_tile (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_BITS+:TILE_BITS]),
              .rd_out (tile_rdata[row][col*TILE_BITS+:TILE_BITS])
          );
        end
      end

      // ======================================================================
      // Read select
      // ======================================================================
      for (row = ROW_TILES; row < SEL_N; row = row + 1) begin : g_row_none
        assign tile_rdata[row] = {PAD_W{1'b0}};
      end

      if (ROW_TILES > 1) begin : g_row_mux
        reg [SEL_W-1:0] row_sel_reg;

        always @(posedge clk) begin
          if (ce && !we) begin
            row_sel_reg <= row_sel;
          end
        end

        assign rdata_pad = tile_rdata[row_sel_reg];
      end else begin : g_row_one
        assign rdata_pad = tile_rdata[0];
      end

      assign rdata = rdata_pad[WIDTH-1:0];

      // Pad columns and a single tile's select, as above
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] unused_rdata = rdata_pad;
      wire [SEL_W-1:0] unused_row_sel = row_sel;
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_flop

      // ======================================================================
      // Flop array
      // ======================================================================
      // The read select spans every address code, and codes past DEPTH read
      // zero, so the read index is always in range.
      wire [WIDTH-1:0] row_data  [0:ROWS-1];
      reg  [WIDTH-1:0] rdata_reg;

      genvar row;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        if (row < DEPTH) begin : g_real
          localparam [31:0] ROW_WORD = row;
          reg [WIDTH-1:0] data_reg;

          always @(posedge clk) begin
            if (ce && we && (addr == ROW_WORD[ADDR_W-1:0])) begin
              data_reg <= wdata;
            end
          end

          assign row_data[row] = data_reg;
        end else begin : g_none
          assign row_data[row] = {WIDTH{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (ce && !we) begin
          rdata_reg <= row_data[addr];
        end
      end

      assign rdata = rdata_reg;

    end
  endgenerate

endmodule
