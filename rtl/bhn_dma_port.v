// ============================================================================
// bhn_dma_port.v : AXI4 I/O-coherent DMA slave
// ============================================================================
`include "bhn_defs.vh"

module bhn_dma_port #(
    parameter DMA_ENTRIES = 4,
    parameter DMA_W       = (DMA_ENTRIES > 1) ? $clog2(DMA_ENTRIES) : 1
) (
    input wire       clk,
    input wire       rst_n,
    input wire       init_done,
    input wire [2:0] slice_id,

    // AXI4 write address
    input  wire [`BHN_AXI_ID_W-1:0] s_axi_awid,
    input  wire [  `BHN_ADDR_W-1:0] s_axi_awaddr,
    input  wire [              7:0] s_axi_awlen,
    input  wire [              2:0] s_axi_awsize,
    input  wire [              1:0] s_axi_awburst,
    input  wire                     s_axi_awlock,
    input  wire [              3:0] s_axi_awcache,
    input  wire [              2:0] s_axi_awprot,
    input  wire [              3:0] s_axi_awqos,
    input  wire                     s_axi_awvalid,
    output wire                     s_axi_awready,

    // AXI4 write data
    input  wire [  `BHN_BEAT_W-1:0] s_axi_wdata,
    input  wire [`BHN_BEAT_W/8-1:0] s_axi_wstrb,
    input  wire                     s_axi_wlast,
    input  wire                     s_axi_wvalid,
    output wire                     s_axi_wready,

    // AXI4 write response
    output wire [`BHN_AXI_ID_W-1:0] s_axi_bid,
    output wire [              1:0] s_axi_bresp,
    output wire                     s_axi_bvalid,
    input  wire                     s_axi_bready,

    // AXI4 read address
    input  wire [`BHN_AXI_ID_W-1:0] s_axi_arid,
    input  wire [  `BHN_ADDR_W-1:0] s_axi_araddr,
    input  wire [              7:0] s_axi_arlen,
    input  wire [              2:0] s_axi_arsize,
    input  wire [              1:0] s_axi_arburst,
    input  wire                     s_axi_arlock,
    input  wire [              3:0] s_axi_arcache,
    input  wire [              2:0] s_axi_arprot,
    input  wire [              3:0] s_axi_arqos,
    input  wire                     s_axi_arvalid,
    output wire                     s_axi_arready,

    // AXI4 read data
    output wire [`BHN_AXI_ID_W-1:0] s_axi_rid,
    output wire [  `BHN_BEAT_W-1:0] s_axi_rdata,
    output wire [              1:0] s_axi_rresp,
    output wire                     s_axi_rlast,
    output wire                     s_axi_rvalid,
    input  wire                     s_axi_rready,

    // Requests to the trackers
    output wire                   dma_req_valid,
    input  wire                   dma_req_ready,
    output wire                   dma_req_write,
    output wire                   dma_req_full,
    output wire [      DMA_W-1:0] dma_req_entry,
    output wire [`BHN_ADDR_W-1:0] dma_req_addr,

    // Write line read by the direct transfer unit
    input  wire [        DMA_W-1:0] dma_wd_entry,
    output wire [2*`BHN_BEAT_W-1:0] dma_wd_data,
    output wire [           64-1:0] dma_wd_strb,

    // Read data and ends from the direct transfer unit
    input wire                   dma_rd_valid,
    input wire [      DMA_W-1:0] dma_rd_entry,
    input wire                   dma_rd_beat,
    input wire [`BHN_BEAT_W-1:0] dma_rd_data,
    input wire                   dma_end_valid,
    input wire [      DMA_W-1:0] dma_end_entry,
    input wire                   dma_end_err,

    // Error log
    output wire                   err_valid,
    output wire [            3:0] err_code,
    output wire [            5:0] err_node,
    output wire [            1:0] err_chan,
    output wire [`BHN_ADDR_W-1:0] err_addr,
    output wire                   err_lost
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam N = DMA_ENTRIES;
  localparam ID_W = `BHN_AXI_ID_W;
  localparam ADDR_W = `BHN_ADDR_W;
  localparam LINE_BITS = 2 * `BHN_BEAT_W;
  localparam LINE_BYTES = LINE_BITS / 8;
  localparam COUNT_W = $clog2(N + 1);
  localparam [COUNT_W-1:0] COUNT_ZERO = {COUNT_W{1'b0}};
  localparam [DMA_W-1:0] INDEX_ZERO = {DMA_W{1'b0}};
  localparam [1:0] CHAN_AXI = 2'd3;

  `include "bhn_dma_addr.vh"

  // Cache, protection and QoS attributes are ignored, exclusive reads are
  // served as normal reads, and beats are counted by len rather than WLAST.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               unused_inputs;
  wire               w_order_in_ready;
  wire [COUNT_W-1:0] w_order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_inputs = ^{s_axi_awcache, s_axi_awprot, s_axi_awqos, s_axi_wlast,
                           s_axi_arlock, s_axi_arcache, s_axi_arprot, s_axi_arqos};

  // ==========================================================================
  // Entry state
  // ==========================================================================
  wire    [           N-1:0] entry_valid;
  wire    [           N-1:0] entry_write;
  wire    [           N-1:0] entry_placed;
  wire    [           N-1:0] entry_done;
  wire    [      N*ID_W-1:0] entry_id;
  wire    [    N*ADDR_W-1:0] entry_addr;
  wire    [         N*8-1:0] entry_len;
  wire    [         N*3-1:0] entry_size;
  wire    [         N*2-1:0] entry_resp;
  wire    [ N*LINE_BITS-1:0] entry_data;
  wire    [N*LINE_BYTES-1:0] entry_strb;
  wire    [           N-1:0] free_vec;

  // ==========================================================================
  // Address acceptance
  // ==========================================================================
  reg                        awready_reg;
  reg                        arready_reg;
  reg                        turn_ar_reg;
  reg                        turn_ar_next;
  reg     [       DMA_W-1:0] aw_entry;
  reg     [       DMA_W-1:0] ar_entry;
  reg     [           N-1:0] aw_onehot;
  reg     [           N-1:0] ar_onehot;
  reg     [           N-1:0] hold_onehot;
  reg                        aw_hold_valid_reg;
  reg                        ar_hold_valid_reg;
  reg     [       DMA_W-1:0] aw_hold_entry_reg;
  reg     [       DMA_W-1:0] ar_hold_entry_reg;

  wire                       aw_take = s_axi_awvalid && awready_reg;
  wire                       ar_take = s_axi_arvalid && arready_reg;
  wire    [           N-1:0] entry_busy = entry_valid | hold_onehot;

  integer                    k;

  // A write takes the lowest free entry and a read the highest, so both
  // channels can be taken in one cycle whenever two entries are free. An
  // entry is busy from the handshake, while its address waits in the holding
  // register.
  always @(*) begin
    aw_entry    = INDEX_ZERO;
    ar_entry    = INDEX_ZERO;
    aw_onehot   = {N{1'b0}};
    ar_onehot   = {N{1'b0}};
    hold_onehot = {N{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      hold_onehot[k] = (aw_hold_valid_reg && (aw_hold_entry_reg == k[DMA_W-1:0])) ||
                       (ar_hold_valid_reg && (ar_hold_entry_reg == k[DMA_W-1:0]));
    end
    for (k = N - 1; k >= 0; k = k - 1) begin
      if (!(entry_valid[k] || hold_onehot[k])) begin
        aw_entry = k[DMA_W-1:0];
      end
    end
    for (k = 0; k < N; k = k + 1) begin
      if (!(entry_valid[k] || hold_onehot[k])) begin
        ar_entry = k[DMA_W-1:0];
      end
    end
    for (k = 0; k < N; k = k + 1) begin
      aw_onehot[k] = aw_take && (aw_entry == k[DMA_W-1:0]);
      ar_onehot[k] = ar_take && (ar_entry == k[DMA_W-1:0]);
    end
  end

  // Free entries in the next cycle
  wire [N-1:0] free_next = (~entry_busy | free_vec) & ~aw_onehot & ~ar_onehot;
  wire         free_next_one = |free_next;
  wire         free_next_two = |(free_next & (free_next -{{(N - 1) {1'b0}}, 1'b1}));

  // With one entry left, the turn passes to the other channel after each
  // handshake, and to a waiting channel while the favoured one is idle.
  always @(*) begin
    turn_ar_next = turn_ar_reg;
    if (aw_take && !ar_take) begin
      turn_ar_next = 1'b1;
    end else if (ar_take && !aw_take) begin
      turn_ar_next = 1'b0;
    end else if (!aw_take && !ar_take) begin
      if (turn_ar_reg && !s_axi_arvalid && s_axi_awvalid) begin
        turn_ar_next = 1'b0;
      end else if (!turn_ar_reg && !s_axi_awvalid && s_axi_arvalid) begin
        turn_ar_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awready_reg <= 1'b0;
      arready_reg <= 1'b0;
      turn_ar_reg <= 1'b0;
    end else begin
      awready_reg <= init_done && (free_next_two || (free_next_one && !turn_ar_next));
      arready_reg <= init_done && (free_next_two || (free_next_one && turn_ar_next));
      turn_ar_reg <= turn_ar_next;
    end
  end

  assign s_axi_awready = awready_reg;
  assign s_axi_arready = arready_reg;

  // ==========================================================================
  // Address holding registers
  // ==========================================================================
  // The address channels arrive late in the cycle, so a taken address is
  // checked and written into its entry one cycle after the handshake.
  reg [  ID_W-1:0] aw_hold_id_reg;
  reg [ADDR_W-1:0] aw_hold_addr_reg;
  reg [       7:0] aw_hold_len_reg;
  reg [       2:0] aw_hold_size_reg;
  reg [       1:0] aw_hold_burst_reg;
  reg              aw_hold_lock_reg;
  reg [  ID_W-1:0] ar_hold_id_reg;
  reg [ADDR_W-1:0] ar_hold_addr_reg;
  reg [       7:0] ar_hold_len_reg;
  reg [       2:0] ar_hold_size_reg;
  reg [       1:0] ar_hold_burst_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_hold_valid_reg <= 1'b0;
      ar_hold_valid_reg <= 1'b0;
    end else begin
      aw_hold_valid_reg <= aw_take;
      ar_hold_valid_reg <= ar_take;
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_hold_entry_reg <= aw_entry;
      aw_hold_id_reg    <= s_axi_awid;
      aw_hold_addr_reg  <= s_axi_awaddr;
      aw_hold_len_reg   <= s_axi_awlen;
      aw_hold_size_reg  <= s_axi_awsize;
      aw_hold_burst_reg <= s_axi_awburst;
      aw_hold_lock_reg  <= s_axi_awlock;
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      ar_hold_entry_reg <= ar_entry;
      ar_hold_id_reg    <= s_axi_arid;
      ar_hold_addr_reg  <= s_axi_araddr;
      ar_hold_len_reg   <= s_axi_arlen;
      ar_hold_size_reg  <= s_axi_arsize;
      ar_hold_burst_reg <= s_axi_arburst;
    end
  end

  // ==========================================================================
  // Address checks
  // ==========================================================================
  wire [1:0] aw_resp;
  wire [1:0] ar_resp;

  bhn_dma_check u_aw_check (
      .addr_low(aw_hold_addr_reg[8:0]),
      .len     (aw_hold_len_reg),
      .size    (aw_hold_size_reg),
      .burst   (aw_hold_burst_reg),
      .slice_id(slice_id),
      .resp    (aw_resp)
  );

  bhn_dma_check u_ar_check (
      .addr_low(ar_hold_addr_reg[8:0]),
      .len     (ar_hold_len_reg),
      .size    (ar_hold_size_reg),
      .burst   (ar_hold_burst_reg),
      .slice_id(slice_id),
      .resp    (ar_resp)
  );

  wire             aw_placed = (aw_resp == `BHN_AXI_OKAY) && !aw_hold_lock_reg;
  wire             ar_placed = (ar_resp == `BHN_AXI_OKAY);

  // ==========================================================================
  // Write data
  // ==========================================================================
  // W beats belong to the oldest write still expecting beats, from the cycle
  // after its entry is written.
  wire             w_head_valid;
  wire [DMA_W-1:0] w_head;
  reg  [      7:0] w_beat_reg;

  wire             w_take = s_axi_wvalid && w_head_valid;
  wire             w_last_beat = (w_beat_reg == entry_len[8*w_head+:8]);
  wire             w_last_take = w_take && w_last_beat;
  wire             w_head_placed = entry_placed[w_head];

  bhn_fifo #(
      .DEPTH(N),
      .WIDTH(DMA_W)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_hold_valid_reg),
      .in_ready (w_order_in_ready),
      .in_data  (aw_hold_entry_reg),
      .out_valid(w_head_valid),
      .out_ready(w_last_take),
      .out_data (w_head),
      .count    (w_order_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat_reg <= 8'd0;
    end else if (w_last_take) begin
      w_beat_reg <= 8'd0;
    end else if (w_take) begin
      w_beat_reg <= w_beat_reg + 8'd1;
    end
  end

  // Beat k writes the half of the line holding Aligned(start) + k * 2^size
  wire [2:0] w_size = entry_size[3*w_head+:3];
  wire [5:0] w_start = entry_addr[ADDR_W*w_head+:6];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] w_offset = bhn_dma_beat_offset(w_start, w_size, w_beat_reg[5:0]);
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_axi_wready = w_head_valid;

  // ==========================================================================
  // Requests in the order they become ready
  // ==========================================================================
  // A read is ready at its address handshake and a write at its last beat.
  // A read leaves the holding register one cycle after its handshake, so it
  // goes ahead of a write whose last beat is taken in that cycle.
  reg  [N*DMA_W-1:0] order_reg;
  reg  [N*DMA_W-1:0] order_next;
  reg  [COUNT_W-1:0] order_count_reg;
  reg  [COUNT_W-1:0] order_count_next;
  reg  [COUNT_W-1:0] order_write_slot;

  wire               push_write = w_last_take && w_head_placed;
  wire               push_read = ar_hold_valid_reg && ar_placed;
  wire               order_pop = dma_req_valid && dma_req_ready;
  wire [COUNT_W-1:0] order_kept = order_count_reg - {{(COUNT_W - 1) {1'b0}}, order_pop};

  always @(*) begin
    order_next = order_pop ? (order_reg >> DMA_W) : order_reg;
    order_write_slot = order_kept + {{(COUNT_W - 1) {1'b0}}, push_read};
    for (k = 0; k < N; k = k + 1) begin
      if (push_read && (order_kept == k[COUNT_W-1:0])) begin
        order_next[DMA_W*k+:DMA_W] = ar_hold_entry_reg;
      end
      if (push_write && (order_write_slot == k[COUNT_W-1:0])) begin
        order_next[DMA_W*k+:DMA_W] = w_head;
      end
    end
    order_count_next = order_write_slot + {{(COUNT_W - 1) {1'b0}}, push_write};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      order_count_reg <= COUNT_ZERO;
    end else begin
      order_count_reg <= order_count_next;
    end
  end

  always @(posedge clk) begin
    order_reg <= order_next;
  end

  assign dma_req_valid = (order_count_reg != COUNT_ZERO);
  assign dma_req_entry = order_reg[DMA_W-1:0];
  assign dma_req_write = entry_write[dma_req_entry];
  assign dma_req_full  = dma_req_write && &entry_strb[LINE_BYTES*dma_req_entry+:LINE_BYTES];
  assign dma_req_addr  = entry_addr[ADDR_W*dma_req_entry+:ADDR_W];

  // ==========================================================================
  // Write line for the direct transfer unit
  // ==========================================================================
  assign dma_wd_data   = entry_data[LINE_BITS*dma_wd_entry+:LINE_BITS];
  assign dma_wd_strb   = entry_strb[LINE_BYTES*dma_wd_entry+:LINE_BYTES];

  // ==========================================================================
  // Entry table and responses
  // ==========================================================================
  bhn_dma_table #(
      .DMA_ENTRIES(N),
      .DMA_W      (DMA_W)
  ) u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .aw_alloc_valid (aw_hold_valid_reg),
      .aw_alloc_entry (aw_hold_entry_reg),
      .aw_alloc_id    (aw_hold_id_reg),
      .aw_alloc_addr  (aw_hold_addr_reg),
      .aw_alloc_len   (aw_hold_len_reg),
      .aw_alloc_size  (aw_hold_size_reg),
      .aw_alloc_resp  (aw_resp),
      .aw_alloc_placed(aw_placed),
      .ar_alloc_valid (ar_hold_valid_reg),
      .ar_alloc_entry (ar_hold_entry_reg),
      .ar_alloc_id    (ar_hold_id_reg),
      .ar_alloc_addr  (ar_hold_addr_reg),
      .ar_alloc_len   (ar_hold_len_reg),
      .ar_alloc_size  (ar_hold_size_reg),
      .ar_alloc_resp  (ar_resp),
      .w_valid        (w_take),
      .w_entry        (w_head),
      .w_half         (w_offset[5]),
      .w_data         (s_axi_wdata),
      .w_strb         (s_axi_wstrb),
      .w_done_valid   (w_last_take && !w_head_placed),
      .w_done_entry   (w_head),
      .dma_rd_valid   (dma_rd_valid),
      .dma_rd_entry   (dma_rd_entry),
      .dma_rd_beat    (dma_rd_beat),
      .dma_rd_data    (dma_rd_data),
      .dma_end_valid  (dma_end_valid),
      .dma_end_entry  (dma_end_entry),
      .dma_end_err    (dma_end_err),
      .free_vec       (free_vec),
      .valid          (entry_valid),
      .write          (entry_write),
      .placed         (entry_placed),
      .done           (entry_done),
      .id             (entry_id),
      .addr           (entry_addr),
      .len            (entry_len),
      .size           (entry_size),
      .resp           (entry_resp),
      .line_data      (entry_data),
      .line_strb      (entry_strb)
  );

  bhn_dma_resp #(
      .DMA_ENTRIES(N),
      .DMA_W      (DMA_W)
  ) u_resp (
      .clk           (clk),
      .rst_n         (rst_n),
      .aw_alloc_valid(aw_hold_valid_reg),
      .aw_alloc_entry(aw_hold_entry_reg),
      .aw_alloc_id   (aw_hold_id_reg),
      .ar_alloc_valid(ar_hold_valid_reg),
      .ar_alloc_entry(ar_hold_entry_reg),
      .ar_alloc_id   (ar_hold_id_reg),
      .valid         (entry_valid),
      .write         (entry_write),
      .done          (entry_done),
      .id            (entry_id),
      .addr          (entry_addr),
      .len           (entry_len),
      .size          (entry_size),
      .resp          (entry_resp),
      .line_data     (entry_data),
      .free_vec      (free_vec),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready)
  );

  // ==========================================================================
  // Error log
  // ==========================================================================
  // An AW and an AR error in one cycle log the write and count the read as
  // lost.
  reg               err_valid_reg;
  reg               err_lost_reg;
  reg               err_aw_reg;
  reg               err_ar_reg;
  reg  [ADDR_W-1:0] err_aw_addr_reg;
  reg  [ADDR_W-1:0] err_ar_addr_reg;
  reg  [ADDR_W-1:0] err_kept_addr_reg;
  wire [ADDR_W-1:0] err_addr_shown;

  wire              aw_error = aw_hold_valid_reg && (aw_resp != `BHN_AXI_OKAY);
  wire              ar_error = ar_hold_valid_reg && (ar_resp != `BHN_AXI_OKAY);

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_lost_reg  <= 1'b0;
    end else begin
      err_valid_reg <= aw_error || ar_error;
      err_lost_reg  <= aw_error && ar_error;
    end
  end

  // The held addresses are copied in every cycle, and the error decision
  // only picks among the copies in the next cycle, so the address checks
  // reach no wide enable. The picks have no reset, because they steer the
  // address alone.
  always @(posedge clk) begin
    err_aw_reg        <= aw_error;
    err_ar_reg        <= ar_error;
    err_aw_addr_reg   <= aw_hold_addr_reg;
    err_ar_addr_reg   <= ar_hold_addr_reg;
    err_kept_addr_reg <= err_addr_shown;
  end

  assign err_addr_shown = err_aw_reg ? err_aw_addr_reg :
                          err_ar_reg ? err_ar_addr_reg : err_kept_addr_reg;

  assign err_valid = err_valid_reg;
  assign err_code = `BHN_ERR_DMA;
  assign err_node = 6'd0;
  assign err_chan = CHAN_AXI;
  assign err_addr = err_addr_shown;
  assign err_lost = err_lost_reg;

endmodule
