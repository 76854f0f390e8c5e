// ============================================================================
// bhn_ram_1r1w.v : one-read one-write RAM wrapper, macro tiles or flops
// ============================================================================
module bhn_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire [        WIDTH-1:0] wmask
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam ADDR_W = $clog2(DEPTH);
  localparam USE_MACRO = (DEPTH * WIDTH > 4096) ? 1 : 0;
  localparam TILE_KIND = (DEPTH <= 32) ? 0 : (DEPTH <= 64) ? 1 : 2;
  localparam TILE_ROWS = (TILE_KIND == 0) ? 32 : (TILE_KIND == 1) ? 64 : 128;
  localparam TILE_BITS = (TILE_KIND == 0) ? 46 : 64;
  localparam TILE_AW = $clog2(TILE_ROWS);
  localparam ROW_TILES = (DEPTH + TILE_ROWS - 1) / TILE_ROWS;
  localparam COL_TILES = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
  localparam SEL_N = 1 << SEL_W;
  localparam PAD_W = COL_TILES * TILE_BITS;
  localparam ROWS = 1 << ADDR_W;

  generate
    if (USE_MACRO != 0) begin : g_macro

      // ======================================================================
      // Address and data split
      // ======================================================================
      wire [TILE_AW-1:0] tile_raddr;
      wire [TILE_AW-1:0] tile_waddr;
      wire [  SEL_W-1:0] rsel;
      wire [  SEL_W-1:0] wsel;
      wire [  PAD_W-1:0] wdata_pad;
      wire [  PAD_W-1:0] wmask_pad;
      wire [  PAD_W-1:0] tile_rdata [0:SEL_N-1];
      wire [  PAD_W-1:0] rdata_pad;

      if (ROW_TILES > 1) begin : g_row_split
        assign tile_raddr = raddr[TILE_AW-1:0];
        assign tile_waddr = waddr[TILE_AW-1:0];
        assign rsel       = raddr[ADDR_W-1:TILE_AW];
        assign wsel       = waddr[ADDR_W-1:TILE_AW];
      end else if (ADDR_W < TILE_AW) begin : g_row_short
        assign tile_raddr = {{(TILE_AW - ADDR_W) {1'b0}}, raddr};
        assign tile_waddr = {{(TILE_AW - ADDR_W) {1'b0}}, waddr};
        assign rsel       = {SEL_W{1'b0}};
        assign wsel       = {SEL_W{1'b0}};
      end else begin : g_row_full
        assign tile_raddr = raddr;
        assign tile_waddr = waddr;
        assign rsel       = {SEL_W{1'b0}};
        assign wsel       = {SEL_W{1'b0}};
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
        assign wmask_pad = {{(PAD_W - WIDTH) {1'b0}}, wmask};
      end else begin : g_nopad
        assign wdata_pad = wdata;
        assign wmask_pad = wmask;
      end

      // ======================================================================
      // Macro tiles
      // ======================================================================
      genvar row, col;
      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row
        wire row_re = re && (rsel == row);
        wire row_we = we && (wsel == row);
        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col
          if (TILE_KIND == 0) begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_re),
                .wen_in   (row_we),
                .raddr_in (tile_raddr),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*TILE_BITS+:TILE_BITS]),
                .wmask_in (wmask_pad[col*TILE_BITS+:TILE_BITS]),
                .rdata_out(tile_rdata[row][col*TILE_BITS+:TILE_BITS])
            );
          end else if (TILE_KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_re),
                .wen_in   (row_we),
                .raddr_in (tile_raddr),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*TILE_BITS+:TILE_BITS]),
                .wmask_in (wmask_pad[col*TILE_BITS+:TILE_BITS]),
                .rdata_out(tile_rdata[row][col*TILE_BITS+:TILE_BITS])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_re),
                .wen_in   (row_we),
                .raddr_in (tile_raddr),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*TILE_BITS+:TILE_BITS]),
                .wmask_in (wmask_pad[col*TILE_BITS+:TILE_BITS]),
                .rdata_out(tile_rdata[row][col*TILE_BITS+:TILE_BITS])
            );
          end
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
        reg [SEL_W-1:0] rsel_reg;

        always @(posedge clk) begin
          if (re) begin
            rsel_reg <= rsel;
          end
        end

        assign rdata_pad = tile_rdata[rsel_reg];
      end else begin : g_row_one
        assign rdata_pad = tile_rdata[0];
      end

      assign rdata = rdata_pad[WIDTH-1:0];

      // The pad columns of the last tile are read and dropped, and a single
      // row tile leaves its select unused.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] unused_rdata = rdata_pad;
      wire [SEL_W-1:0] unused_rsel = rsel;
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
            if (we && (waddr == ROW_WORD[ADDR_W-1:0])) begin
              data_reg <= (data_reg & ~wmask) | (wdata & wmask);
            end
          end

          assign row_data[row] = data_reg;
        end else begin : g_none
          assign row_data[row] = {WIDTH{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= row_data[raddr];
        end
      end

      assign rdata = rdata_reg;

    end
  endgenerate

endmodule
