// ============================================================================
// bhn_regs.v : APB4 registers, error log, counters and interrupt
// ============================================================================
`include "bhn_defs.vh"

module bhn_regs #(
    parameter NUM_CORES  = 64,
    parameter TRACKERS   = 64,
    parameter SETS       = 2048,
    parameter WAYS       = 16,
    parameter SHARER_FMT = 0,
    parameter ERR_PORTS  = 8,
    parameter CNT_INC_W  = $clog2(NUM_CORES + 1),
    parameter SET_W      = (SETS > 1) ? $clog2(SETS) : 1,
    parameter WAY_W      = (WAYS > 1) ? $clog2(WAYS) : 1,
    parameter ECC_CNT_W  = $clog2(WAYS + 1)
) (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] slice_id,

    // APB4
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    // Status and control
    input  wire        init_done,
    input  wire        flush_busy,
    input  wire        flush_done,
    output wire        flush_start,
    output wire [10:0] flush_set,
    output wire [ 3:0] flush_way,
    output wire        older_wins,
    output wire [ 5:0] scrub_period_next,
    output wire [15:0] patrol_period,
    output wire        irq,

    // Error injection into the next directory row write
    output wire       inj_armed,
    output wire [6:0] inj_bit0,
    output wire [6:0] inj_bit1,
    output wire       inj_double,
    output wire [3:0] inj_way,
    output wire       inj_target,
    input  wire       inj_done,

    // Directory error events, one per lookup
    input wire                 ecc_valid,
    input wire [ECC_CNT_W-1:0] ecc_ce_count,
    input wire [ECC_CNT_W-1:0] ecc_ue_count,
    input wire                 ecc_hard,
    input wire [    SET_W-1:0] ecc_set,
    input wire [    WAY_W-1:0] ecc_ce_way,
    input wire [          7:0] ecc_ce_syndrome,
    input wire [    WAY_W-1:0] ecc_ue_way,

    // Error events, port 0 highest in priority. A unit pulses err_lost when
    // it drops an event because an earlier one still waits.
    input wire [            ERR_PORTS-1:0] err_valid,
    input wire [            ERR_PORTS-1:0] err_lost,
    input wire [          4*ERR_PORTS-1:0] err_code,
    input wire [`BHN_NODE_W*ERR_PORTS-1:0] err_node,
    input wire [          2*ERR_PORTS-1:0] err_chan,
    input wire [`BHN_ADDR_W*ERR_PORTS-1:0] err_addr,

    // Counter events
    input wire                 cnt_fill,
    input wire                 cnt_retry,
    input wire                 cnt_lookup,
    input wire                 cnt_evict,
    input wire [CNT_INC_W-1:0] cnt_abort_conflict,
    input wire [CNT_INC_W-1:0] cnt_abort_capacity,
    input wire [CNT_INC_W-1:0] cnt_abort_other,
    input wire [CNT_INC_W-1:0] cnt_false_conflict,
    input wire                 cnt_overflow
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_BUILD = 12'h004;
  localparam [11:0] ADDR_STATUS = 12'h008;
  localparam [11:0] ADDR_POLICY = 12'h00C;
  localparam [11:0] ADDR_SCRUB = 12'h010;
  localparam [11:0] ADDR_FLUSH = 12'h014;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h018;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h01C;
  localparam [11:0] ADDR_ERR_INFO = 12'h020;
  localparam [11:0] ADDR_ERR_ADDR_LO = 12'h024;
  localparam [11:0] ADDR_ERR_ADDR_HI = 12'h028;
  localparam [11:0] ADDR_ERR_CLEAR = 12'h02C;
  localparam [11:0] ADDR_PATROL = 12'h030;
  localparam [11:0] ADDR_ECC_INJECT = 12'h034;
  localparam [11:0] ADDR_ECC_CE_INFO = 12'h038;
  localparam [11:0] ADDR_CNT_FIRST = 12'h040;
  localparam [11:0] ADDR_CNT_CONTROL = 12'h064;
  localparam [11:0] ADDR_CNT_ECC_FIRST = 12'h068;

  localparam [31:0] ID_VALUE = 32'h4248_4E01;

  localparam COUNTERS = 11;
  localparam COUNTERS_LOW = 9;
  localparam CNT_FILLS = 0;
  localparam CNT_RETRIES = 1;
  localparam CNT_LOOKUPS = 2;
  localparam CNT_EVICTIONS = 3;
  localparam CNT_ABORT_CONFLICT = 4;
  localparam CNT_ABORT_CAPACITY = 5;
  localparam CNT_ABORT_OTHER = 6;
  localparam CNT_FALSE_CONFLICT = 7;
  localparam CNT_OVERFLOW = 8;
  localparam CNT_ECC_CORRECTED = 9;
  localparam CNT_ECC_UNCORRECTED = 10;

  // Counter increments are wide enough for every core or every way.
  localparam INC_W = (CNT_INC_W > ECC_CNT_W) ? CNT_INC_W : ECC_CNT_W;

  localparam IRQ_W = 4;
  localparam IRQ_ERROR = 0;
  localparam IRQ_FLUSH = 1;
  localparam IRQ_WRAP = 2;
  localparam IRQ_FATAL = 3;

  // Directory error log entries
  localparam [3:0] ERR_DIR_UNCORR = 4'hD;
  localparam [3:0] ERR_DIR_HARD = 4'hE;
  localparam CHAN_W = 3;
  localparam [CHAN_W-1:0] CHAN_DIR = 3'd4;

  // BUILD fields
  localparam [31:0] NUM_CORES_WORD = NUM_CORES;
  localparam [31:0] TRACKERS_WORD = TRACKERS;
  localparam [31:0] WAYS_LOG_WORD = $clog2(WAYS);
  localparam [31:0] SETS_LOG_WORD = $clog2(SETS);
  localparam [31:0] SHARER_FMT_WORD = SHARER_FMT;

  // FLUSH set and way masks
  localparam [31:0] SET_MASK_WORD = (32'd1 << $clog2(SETS)) - 32'd1;
  localparam [31:0] WAY_MASK_WORD = (32'd1 << $clog2(WAYS)) - 32'd1;
  localparam [10:0] SET_MASK = SET_MASK_WORD[10:0];
  localparam [3:0] WAY_MASK = WAY_MASK_WORD[3:0];

  // The strap is registered so that no input reaches PRDATA combinationally.
  reg [2:0] slice_id_reg;

  always @(posedge clk) begin
    slice_id_reg <= slice_id;
  end

  wire [31:0] build_value = {
    4'd0,
    slice_id_reg,
    SHARER_FMT_WORD[0],
    SETS_LOG_WORD[3:0],
    WAYS_LOG_WORD[3:0],
    TRACKERS_WORD[7:0],
    NUM_CORES_WORD[7:0]
  };

  // ==========================================================================
  // APB decode
  // ==========================================================================
  localparam SEL_ID = 0;
  localparam SEL_BUILD = 1;
  localparam SEL_STATUS = 2;
  localparam SEL_POLICY = 3;
  localparam SEL_SCRUB = 4;
  localparam SEL_FLUSH = 5;
  localparam SEL_IRQ_ENABLE = 6;
  localparam SEL_IRQ_STATUS = 7;
  localparam SEL_ERR_INFO = 8;
  localparam SEL_ERR_ADDR_LO = 9;
  localparam SEL_ERR_ADDR_HI = 10;
  localparam SEL_ERR_CLEAR = 11;
  localparam SEL_CNT_CONTROL = 12;
  localparam SEL_PATROL = 13;
  localparam SEL_ECC_INJECT = 14;
  localparam SEL_ECC_CE_INFO = 15;
  localparam SEL_CNT_FIRST = 16;
  localparam SELS = SEL_CNT_FIRST + COUNTERS;

  wire [    11:0] addr = {s_apb_paddr[11:2], 2'b00};
  wire [SELS-1:0] addr_hit;

  assign addr_hit[SEL_ID]          = (addr == ADDR_ID);
  assign addr_hit[SEL_BUILD]       = (addr == ADDR_BUILD);
  assign addr_hit[SEL_STATUS]      = (addr == ADDR_STATUS);
  assign addr_hit[SEL_POLICY]      = (addr == ADDR_POLICY);
  assign addr_hit[SEL_SCRUB]       = (addr == ADDR_SCRUB);
  assign addr_hit[SEL_FLUSH]       = (addr == ADDR_FLUSH);
  assign addr_hit[SEL_IRQ_ENABLE]  = (addr == ADDR_IRQ_ENABLE);
  assign addr_hit[SEL_IRQ_STATUS]  = (addr == ADDR_IRQ_STATUS);
  assign addr_hit[SEL_ERR_INFO]    = (addr == ADDR_ERR_INFO);
  assign addr_hit[SEL_ERR_ADDR_LO] = (addr == ADDR_ERR_ADDR_LO);
  assign addr_hit[SEL_ERR_ADDR_HI] = (addr == ADDR_ERR_ADDR_HI);
  assign addr_hit[SEL_ERR_CLEAR]   = (addr == ADDR_ERR_CLEAR);
  assign addr_hit[SEL_CNT_CONTROL] = (addr == ADDR_CNT_CONTROL);
  assign addr_hit[SEL_PATROL]      = (addr == ADDR_PATROL);
  assign addr_hit[SEL_ECC_INJECT]  = (addr == ADDR_ECC_INJECT);
  assign addr_hit[SEL_ECC_CE_INFO] = (addr == ADDR_ECC_CE_INFO);

  // The directory error counters follow CNT_CONTROL.
  genvar counter;
  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter_hit
      localparam [31:0] OFFSET_WORD = (counter < COUNTERS_LOW) ?
          {20'd0, ADDR_CNT_FIRST} + 32'd4 * counter :
          {20'd0, ADDR_CNT_ECC_FIRST} + 32'd4 * (counter - COUNTERS_LOW);
      assign addr_hit[SEL_CNT_FIRST+counter] = (addr == OFFSET_WORD[11:0]);
    end
  endgenerate

  // The setup phase decodes the address into these registers, so the access
  // phase sees no wide decode of the APB inputs. They load in every selected
  // cycle, so a transfer held across reset loads them in its access phase.
  reg [SELS-1:0] sel_reg;
  reg            write_reg;
  reg            unmapped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_reg      <= {SELS{1'b0}};
      write_reg    <= 1'b0;
      unmapped_reg <= 1'b0;
    end else if (s_apb_psel) begin
      sel_reg      <= addr_hit;
      write_reg    <= s_apb_pwrite;
      unmapped_reg <= !(|addr_hit);
    end
  end

  // Write strobes
  wire       apb_complete;
  wire       write_access = apb_complete && write_reg;
  wire [3:0] byte_en = {4{write_access}} & s_apb_pstrb;

  wire       write_policy = byte_en[0] && sel_reg[SEL_POLICY];
  wire       write_scrub = byte_en[0] && sel_reg[SEL_SCRUB];
  wire       write_patrol = sel_reg[SEL_PATROL];
  wire       write_inject = sel_reg[SEL_ECC_INJECT];
  wire       flush_pending;
  wire       write_flush = sel_reg[SEL_FLUSH] && !flush_pending;
  wire       write_irq_enable = byte_en[0] && sel_reg[SEL_IRQ_ENABLE];
  wire       write_irq_status = byte_en[0] && sel_reg[SEL_IRQ_STATUS];
  wire       write_err_clear = byte_en[0] && sel_reg[SEL_ERR_CLEAR] && s_apb_pwdata[0];
  wire       write_cnt_clear = byte_en[0] && sel_reg[SEL_CNT_CONTROL] && s_apb_pwdata[0];

  // Both clears fan out to wide register groups, so they are registered and
  // act one cycle after the access. The next access phase is at least one
  // cycle later again, so a read never sees the delay.
  reg        err_clear_reg;
  reg        cnt_clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_clear_reg <= 1'b0;
      cnt_clear_reg <= 1'b0;
    end else begin
      err_clear_reg <= write_err_clear;
      cnt_clear_reg <= write_cnt_clear;
    end
  end

  // ==========================================================================
  // Control registers
  // ==========================================================================
  reg             older_wins_reg;
  reg [      5:0] scrub_period_reg;
  reg [     10:0] flush_set_reg;
  reg [      3:0] flush_way_reg;
  reg             flush_start_reg;
  reg [IRQ_W-1:0] irq_enable_reg;

  reg [     15:0] patrol_period_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      older_wins_reg    <= 1'b0;
      scrub_period_reg  <= 6'd0;
      patrol_period_reg <= 16'd0;
      flush_set_reg    <= 11'd0;
      flush_way_reg    <= 4'd0;
      flush_start_reg  <= 1'b0;
      irq_enable_reg   <= {IRQ_W{1'b0}};
    end else begin
      if (write_policy) begin
        older_wins_reg <= s_apb_pwdata[0];
      end
      if (write_scrub) begin
        scrub_period_reg <= s_apb_pwdata[5:0];
      end
      if (write_patrol && byte_en[0]) begin
        patrol_period_reg[7:0] <= s_apb_pwdata[7:0];
      end
      if (write_patrol && byte_en[1]) begin
        patrol_period_reg[15:8] <= s_apb_pwdata[15:8];
      end
      if (write_flush && byte_en[0]) begin
        flush_set_reg[7:0] <= s_apb_pwdata[7:0] & SET_MASK[7:0];
      end
      if (write_flush && byte_en[1]) begin
        flush_set_reg[10:8] <= s_apb_pwdata[10:8] & SET_MASK[10:8];
      end
      if (write_flush && byte_en[2]) begin
        flush_way_reg <= s_apb_pwdata[19:16] & WAY_MASK;
      end
      flush_start_reg <= write_flush && byte_en[3] && s_apb_pwdata[31];
      if (write_irq_enable) begin
        irq_enable_reg <= s_apb_pwdata[IRQ_W-1:0];
      end
    end
  end

  // Busy covers the start pulse, so a flush reads busy from the cycle after
  // the write that started it.
  assign flush_pending = flush_busy || flush_start_reg;

  assign older_wins   = older_wins_reg;
  assign scrub_period_next = write_scrub ? s_apb_pwdata[5:0] : scrub_period_reg;
  assign patrol_period = patrol_period_reg;
  assign flush_start  = flush_start_reg;
  assign flush_set    = flush_set_reg;
  assign flush_way    = flush_way_reg;

  // ==========================================================================
  // Error injection
  // ==========================================================================
  reg  [6:0] inj_bit0_reg;
  reg  [6:0] inj_bit1_reg;
  reg        inj_double_reg;
  reg  [3:0] inj_way_reg;
  reg        inj_target_reg;
  reg        inj_armed_reg;
  reg        inj_done_reg;

  // A write that arms wins over a flip applied in the same cycle, so the new
  // setting is applied to a later row write. Writing armed as zero disarms.
  wire       write_arm = write_inject && byte_en[3];
  wire       arm_now = write_arm && s_apb_pwdata[31];

  always @(posedge clk) begin
    if (!rst_n) begin
      inj_bit0_reg   <= 7'd0;
      inj_bit1_reg   <= 7'd0;
      inj_double_reg <= 1'b0;
      inj_way_reg    <= 4'd0;
      inj_target_reg <= 1'b0;
      inj_armed_reg  <= 1'b0;
      inj_done_reg   <= 1'b0;
    end else begin
      if (write_inject && byte_en[0]) begin
        inj_bit0_reg <= s_apb_pwdata[6:0];
      end
      if (write_inject && byte_en[1]) begin
        inj_bit1_reg   <= s_apb_pwdata[14:8];
        inj_double_reg <= s_apb_pwdata[15];
      end
      if (write_inject && byte_en[2]) begin
        inj_way_reg    <= s_apb_pwdata[19:16];
        inj_target_reg <= s_apb_pwdata[20];
      end
      if (write_arm) begin
        inj_armed_reg <= s_apb_pwdata[31];
      end else if (inj_done) begin
        inj_armed_reg <= 1'b0;
      end
      if (arm_now) begin
        inj_done_reg <= 1'b0;
      end else if (inj_done && inj_armed_reg) begin
        inj_done_reg <= 1'b1;
      end
    end
  end

  assign inj_armed  = inj_armed_reg;
  assign inj_bit0   = inj_bit0_reg;
  assign inj_bit1   = inj_bit1_reg;
  assign inj_double = inj_double_reg;
  assign inj_way    = inj_way_reg;
  assign inj_target = inj_target_reg;

  // ==========================================================================
  // Directory error events
  // ==========================================================================
  // The events are registered on entry, because the pipeline's D3 outputs
  // cross the die to reach this block.
  reg                 ecc_valid_reg;
  reg [ECC_CNT_W-1:0] ecc_ce_count_reg;
  reg [ECC_CNT_W-1:0] ecc_ue_count_reg;
  reg                 ecc_hard_reg;
  reg [    SET_W-1:0] ecc_set_reg;
  reg [    WAY_W-1:0] ecc_ce_way_reg;
  reg [          7:0] ecc_ce_syndrome_reg;
  reg [    WAY_W-1:0] ecc_ue_way_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_valid_reg <= 1'b0;
    end else begin
      ecc_valid_reg <= ecc_valid;
    end
  end

  always @(posedge clk) begin
    if (ecc_valid) begin
      ecc_ce_count_reg    <= ecc_ce_count;
      ecc_ue_count_reg    <= ecc_ue_count;
      ecc_hard_reg        <= ecc_hard;
      ecc_set_reg         <= ecc_set;
      ecc_ce_way_reg      <= ecc_ce_way;
      ecc_ce_syndrome_reg <= ecc_ce_syndrome;
      ecc_ue_way_reg      <= ecc_ue_way;
    end
  end

  wire ecc_corrected = ecc_valid_reg && ((ecc_ce_count_reg != {ECC_CNT_W{1'b0}}) || ecc_hard_reg);
  wire ecc_uncorrected = ecc_valid_reg && (ecc_ue_count_reg != {ECC_CNT_W{1'b0}});
  wire ecc_hard_error = ecc_valid_reg && ecc_hard_reg;

  // Latest corrected error
  reg ce_info_valid_reg;
  reg ce_info_hard_reg;
  reg [SET_W-1:0] ce_info_set_reg;
  reg [WAY_W-1:0] ce_info_way_reg;
  reg [7:0] ce_info_syndrome_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_info_valid_reg    <= 1'b0;
      ce_info_hard_reg     <= 1'b0;
      ce_info_set_reg      <= {SET_W{1'b0}};
      ce_info_way_reg      <= {WAY_W{1'b0}};
      ce_info_syndrome_reg <= 8'd0;
    end else if (ecc_corrected) begin
      ce_info_valid_reg    <= 1'b1;
      ce_info_hard_reg     <= ecc_hard_reg;
      ce_info_set_reg      <= ecc_set_reg;
      ce_info_way_reg      <= ecc_ce_way_reg;
      ce_info_syndrome_reg <= ecc_ce_syndrome_reg;
    end
  end

  // Set and way are widened through 16-bit words, because a replication of
  // zero width is not legal Verilog-2005.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] ce_info_set_word = {{(16 - SET_W) {1'b0}}, ce_info_set_reg};
  wire [15:0] ce_info_way_word = {{(16 - WAY_W) {1'b0}}, ce_info_way_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] ce_info_value;

  assign ce_info_value[10:0]  = ce_info_set_word[10:0];
  assign ce_info_value[11]    = 1'b0;
  assign ce_info_value[15:12] = ce_info_way_word[3:0];
  assign ce_info_value[23:16] = ce_info_syndrome_reg;
  assign ce_info_value[24]    = ce_info_hard_reg;
  assign ce_info_value[30:25] = 6'd0;
  assign ce_info_value[31]    = ce_info_valid_reg;

  // Log entry of the lookup. An uncorrectable way is logged ahead of a hard
  // error, and only the lowest way of either kind.
  wire                   dir_err_valid = ecc_uncorrected || ecc_hard_error;
  wire [            3:0] dir_err_code = ecc_uncorrected ? ERR_DIR_UNCORR : ERR_DIR_HARD;
  wire [      WAY_W-1:0] dir_err_way = ecc_uncorrected ? ecc_ue_way_reg : ecc_ce_way_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           15:0] dir_err_way_word = {{(16 - WAY_W) {1'b0}}, dir_err_way};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`BHN_ADDR_W-1:0] dir_err_addr;

  assign dir_err_addr[15:0]             = {{(16 - SET_W) {1'b0}}, ecc_set_reg};
  assign dir_err_addr[19:16]            = dir_err_way_word[3:0];
  assign dir_err_addr[`BHN_ADDR_W-1:20] = {(`BHN_ADDR_W - 20) {1'b0}};

  // ==========================================================================
  // Error merge
  // ==========================================================================
  reg                       err_in_valid_reg;
  reg                       err_in_multi_reg;
  reg                       err_in_lost_reg;
  reg     [            3:0] err_in_code_reg;
  reg     [`BHN_NODE_W-1:0] err_in_node_reg;
  reg     [     CHAN_W-1:0] err_in_chan_reg;
  reg     [`BHN_ADDR_W-1:0] err_in_addr_reg;

  reg                       err_pick_valid;
  reg                       err_pick_multi;
  reg     [            3:0] err_pick_code;
  reg     [`BHN_NODE_W-1:0] err_pick_node;
  reg     [     CHAN_W-1:0] err_pick_chan;
  reg     [`BHN_ADDR_W-1:0] err_pick_addr;

  integer                   port;

  // Lowest port wins, others count as overflow. The directory event comes
  // after every port.
  always @(*) begin
    err_pick_valid = dir_err_valid;
    err_pick_multi = 1'b0;
    err_pick_code  = dir_err_code;
    err_pick_node  = {`BHN_NODE_W{1'b0}};
    err_pick_chan  = CHAN_DIR;
    err_pick_addr  = dir_err_addr;
    for (port = ERR_PORTS - 1; port >= 0; port = port - 1) begin
      if (err_valid[port]) begin
        err_pick_multi = err_pick_multi || err_pick_valid;
        err_pick_valid = 1'b1;
        err_pick_code  = err_code[4*port+:4];
        err_pick_node  = err_node[`BHN_NODE_W*port+:`BHN_NODE_W];
        err_pick_chan  = {1'b0, err_chan[2*port+:2]};
        err_pick_addr  = err_addr[`BHN_ADDR_W*port+:`BHN_ADDR_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_in_valid_reg <= 1'b0;
      err_in_multi_reg <= 1'b0;
      err_in_lost_reg  <= 1'b0;
    end else begin
      err_in_valid_reg <= err_pick_valid;
      err_in_multi_reg <= err_pick_multi;
      err_in_lost_reg  <= |err_lost;
    end
  end

  always @(posedge clk) begin
    if (err_pick_valid) begin
      err_in_code_reg <= err_pick_code;
      err_in_node_reg <= err_pick_node;
      err_in_chan_reg <= err_pick_chan;
      err_in_addr_reg <= err_pick_addr;
    end
  end

  // ==========================================================================
  // Error log
  // ==========================================================================
  reg                    log_valid_reg;
  reg                    log_overflow_reg;
  reg                    lost_pending_reg;
  reg  [            3:0] log_code_reg;
  reg  [`BHN_NODE_W-1:0] log_node_reg;
  reg  [     CHAN_W-1:0] log_chan_reg;
  reg  [`BHN_ADDR_W-1:0] log_addr_reg;

  // A clear and a new error in one cycle leave the new error logged.
  wire                   log_held = log_valid_reg && !err_clear_reg;

  // A dropped event that finds the log empty is kept as pending overflow.
  // The unit that dropped it still holds an earlier event, and the entry
  // logged for that event carries the overflow bit.
  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg    <= 1'b0;
      log_overflow_reg <= 1'b0;
      lost_pending_reg <= 1'b0;
      log_code_reg     <= 4'd0;
      log_node_reg     <= {`BHN_NODE_W{1'b0}};
      log_chan_reg     <= {CHAN_W{1'b0}};
      log_addr_reg     <= {`BHN_ADDR_W{1'b0}};
    end else begin
      if (err_clear_reg) begin
        log_valid_reg    <= 1'b0;
        log_overflow_reg <= 1'b0;
      end
      if (log_held) begin
        if (err_in_valid_reg || err_in_lost_reg) begin
          log_overflow_reg <= 1'b1;
        end
      end else if (err_in_valid_reg) begin
        log_valid_reg    <= 1'b1;
        log_overflow_reg <= err_in_multi_reg || err_in_lost_reg || lost_pending_reg;
        lost_pending_reg <= 1'b0;
        log_code_reg     <= err_in_code_reg;
        log_node_reg     <= err_in_node_reg;
        log_chan_reg     <= err_in_chan_reg;
        log_addr_reg     <= err_in_addr_reg;
      end else if (err_in_lost_reg) begin
        lost_pending_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================
  wire [INC_W*COUNTERS-1:0] cnt_inc;
  reg  [INC_W*COUNTERS-1:0] cnt_inc_reg;
  wire [   32*COUNTERS-1:0] counter_value;
  wire [      COUNTERS-1:0] counter_wrap;
  // Increments are widened through words of twice the width, because a
  // replication of zero width is not legal Verilog-2005.
  localparam WIDE_W = 2 * INC_W;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] abort_conflict_word = {{(WIDE_W - CNT_INC_W) {1'b0}}, cnt_abort_conflict};
  wire [WIDE_W-1:0] abort_capacity_word = {{(WIDE_W - CNT_INC_W) {1'b0}}, cnt_abort_capacity};
  wire [WIDE_W-1:0] abort_other_word = {{(WIDE_W - CNT_INC_W) {1'b0}}, cnt_abort_other};
  wire [WIDE_W-1:0] false_conflict_word = {{(WIDE_W - CNT_INC_W) {1'b0}}, cnt_false_conflict};

  // The directory increments are taken from the registered events, so they
  // count one cycle later than the others.
  wire [WIDE_W-1:0] ecc_ce_word = {{(WIDE_W - ECC_CNT_W) {1'b0}}, ecc_ce_count_reg};
  wire [WIDE_W-1:0] ecc_ue_word = {{(WIDE_W - ECC_CNT_W) {1'b0}}, ecc_ue_count_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  assign cnt_inc[INC_W*CNT_FILLS+:INC_W] = {{(INC_W - 1) {1'b0}}, cnt_fill};
  assign cnt_inc[INC_W*CNT_RETRIES+:INC_W] = {{(INC_W - 1) {1'b0}}, cnt_retry};
  assign cnt_inc[INC_W*CNT_LOOKUPS+:INC_W] = {{(INC_W - 1) {1'b0}}, cnt_lookup};
  assign cnt_inc[INC_W*CNT_EVICTIONS+:INC_W] = {{(INC_W - 1) {1'b0}}, cnt_evict};
  assign cnt_inc[INC_W*CNT_ABORT_CONFLICT+:INC_W] = abort_conflict_word[INC_W-1:0];
  assign cnt_inc[INC_W*CNT_ABORT_CAPACITY+:INC_W] = abort_capacity_word[INC_W-1:0];
  assign cnt_inc[INC_W*CNT_ABORT_OTHER+:INC_W] = abort_other_word[INC_W-1:0];
  assign cnt_inc[INC_W*CNT_FALSE_CONFLICT+:INC_W] = false_conflict_word[INC_W-1:0];
  assign cnt_inc[INC_W*CNT_OVERFLOW+:INC_W] = {{(INC_W - 1) {1'b0}}, cnt_overflow};
  assign cnt_inc[INC_W*CNT_ECC_CORRECTED+:INC_W] = {INC_W{ecc_valid_reg}} & ecc_ce_word[INC_W-1:0];
  assign cnt_inc[INC_W*CNT_ECC_UNCORRECTED+:INC_W] =
      {INC_W{ecc_valid_reg}} & ecc_ue_word[INC_W-1:0];

  // Increments are registered first to keep the adders off the senders'
  // paths.
  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_inc_reg <= {(INC_W * COUNTERS) {1'b0}};
    end else begin
      cnt_inc_reg <= cnt_inc;
    end
  end

  generate
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin : g_counter
      reg [31:0] value_reg;
      reg [15:0] high_next_reg;
      wire [INC_W-1:0] inc = cnt_inc_reg[INC_W*counter+:INC_W];
      wire [16:0] low_half_sum = {1'b0, value_reg[15:0]} + {{(17 - INC_W) {1'b0}}, inc};

      // The wrap is taken from the register and the small increment, not from
      // a 32-bit carry, for timing. The count wraps when every bit above the
      // increment's width is set and the low bits carry out.
      wire [INC_W:0] low_sum = {1'b0, value_reg[INC_W-1:0]} + {1'b0, inc};
      wire wrap = (&value_reg[31:INC_W]) && low_sum[INC_W];

      // A count adds only in its low 16 bits, and their carry selects
      // high_next_reg, the high half plus one, so no 32-bit add sits in the
      // cycle. An increment is far below 2^16, so the low half cannot carry in
      // two cycles running and high_next_reg is current whenever it is used.
      always @(posedge clk) begin
        if (!rst_n || cnt_clear_reg) begin
          value_reg     <= 32'd0;
          high_next_reg <= 16'd1;
        end else begin
          value_reg <= {low_half_sum[16] ? high_next_reg : value_reg[31:16], low_half_sum[15:0]};
          high_next_reg <= value_reg[31:16] + 16'd1;
        end
      end

      assign counter_wrap[counter] = wrap && !cnt_clear_reg;
      assign counter_value[32*counter+:32] = value_reg;
    end
  endgenerate

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  reg  [IRQ_W-1:0] irq_status_reg;
  reg              irq_reg;
  wire [IRQ_W-1:0] irq_set;

  assign irq_set[IRQ_ERROR] = err_in_valid_reg || err_in_lost_reg;
  assign irq_set[IRQ_FLUSH] = flush_done;
  assign irq_set[IRQ_WRAP]  = |counter_wrap;
  assign irq_set[IRQ_FATAL] = ecc_uncorrected;

  // Set wins over clear
  wire [IRQ_W-1:0] irq_clear = {IRQ_W{write_irq_status}} & s_apb_pwdata[IRQ_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg;

  // ==========================================================================
  // Read data
  // ==========================================================================
  // Read data is an AND-OR of the registered selects, so it is ready early in
  // the access phase. Writes and unmapped offsets read as zero.
  reg [31:0] read_value;
  integer    word;

  always @(*) begin
    read_value = ({32{sel_reg[SEL_ID]}} & ID_VALUE) |
        ({32{sel_reg[SEL_BUILD]}} & build_value) |
        ({32{sel_reg[SEL_STATUS]}} & {30'd0, flush_pending, init_done}) |
        ({32{sel_reg[SEL_POLICY]}} & {31'd0, older_wins_reg}) |
        ({32{sel_reg[SEL_SCRUB]}} & {26'd0, scrub_period_reg}) |
        ({32{sel_reg[SEL_FLUSH]}} & {flush_pending, 11'd0, flush_way_reg, 5'd0, flush_set_reg}) |
        ({32{sel_reg[SEL_IRQ_ENABLE]}} & {{(32 - IRQ_W) {1'b0}}, irq_enable_reg}) |
        ({32{sel_reg[SEL_IRQ_STATUS]}} & {{(32 - IRQ_W) {1'b0}}, irq_status_reg}) |
        ({32{sel_reg[SEL_ERR_INFO]}} &
         {17'd0, log_chan_reg, log_node_reg, log_code_reg, log_overflow_reg, log_valid_reg}) |
        ({32{sel_reg[SEL_ERR_ADDR_LO]}} & log_addr_reg[31:0]) |
        ({32{sel_reg[SEL_ERR_ADDR_HI]}} & {16'd0, log_addr_reg[47:32]}) |
        ({32{sel_reg[SEL_PATROL]}} & {16'd0, patrol_period_reg}) |
        ({32{sel_reg[SEL_ECC_INJECT]}} & {
          inj_armed_reg,
          inj_done_reg,
          9'd0,
          inj_target_reg,
          inj_way_reg,
          inj_double_reg,
          inj_bit1_reg,
          1'b0,
          inj_bit0_reg
        }) |
        ({32{sel_reg[SEL_ECC_CE_INFO]}} & ce_info_value);
    for (word = 0; word < COUNTERS; word = word + 1) begin
      read_value = read_value | ({32{sel_reg[SEL_CNT_FIRST+word]}} & counter_value[32*word+:32]);
    end
  end

  // PREADY is low in reset, so a transfer held across reset completes only
  // after the selects have loaded.
  reg pready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg <= 1'b0;
    end else begin
      pready_reg <= 1'b1;
    end
  end

  // Ignored APB inputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_pprot = s_apb_pprot;
  wire [1:0] unused_paddr = s_apb_paddr[1:0];
  wire [9:0] unused_pwdata = s_apb_pwdata[30:21];
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_apb_prdata  = write_reg ? 32'd0 : read_value;
  assign apb_complete  = s_apb_psel && s_apb_penable && pready_reg;
  assign s_apb_pready  = pready_reg;
  assign s_apb_pslverr = unmapped_reg;

endmodule
