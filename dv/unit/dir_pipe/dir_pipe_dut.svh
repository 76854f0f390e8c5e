// ============================================================================
// dir_pipe_dut.svh : directory pipeline under test and its geometry
// ============================================================================
  // ==========================================================================
  // Geometry from the entry layout
  // ==========================================================================
  localparam CORE_W     = $clog2(NUM_CORES);
  localparam SET_W      = $clog2(SETS);
  localparam WAY_W      = $clog2(WAYS);
  localparam TRK_W      = $clog2(TRACKERS);
  localparam BANK_SH    = $clog2(DIR_BANKS);
  localparam BANK_W     = (DIR_BANKS > 1) ? BANK_SH : 1;
  localparam ROW_W      = $clog2(SETS / DIR_BANKS);
  localparam TAG_W      = 48 - 9 - SET_W;
  localparam ENTRY_W    = (SHARER_FMT == 0) ? 35 + TAG_W : 4 + TAG_W + NUM_CORES + 2 * (CORE_W + 3);
  localparam SLOT_W     = (ENTRY_W > 64) ? ENTRY_W : 64;
  localparam ROW_BITS   = WAYS * SLOT_W;
  localparam GROUP_SIZE = (NUM_CORES > 16) ? NUM_CORES / 16 : 1;
  localparam LEVELS     = WAY_W;
  localparam EVB_CNT_W  = $clog2(EVB_ENTRIES + 1);

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                         init_active;
  logic [                 15:0] init_row;
  logic                         evq_in_valid;
  wire                          evq_in_ready;
  logic [           CORE_W-1:0] evq_in_src;
  logic [                  7:0] evq_in_tag;
  logic [                 47:0] evq_in_addr;
  wire                          rsp_evq_valid;
  logic                         rsp_evq_ready;
  wire  [       `BHN_RSP_W-1:0] rsp_evq_flit;
  logic                         iss_valid;
  wire                          iss_ready;
  logic [            TRK_W-1:0] iss_id;
  logic [        `BHN_RC_W-1:0] iss_class;
  logic [           CORE_W-1:0] iss_src;
  logic [                 47:0] iss_addr;
  wire  [                  2:0] blk_set_valid;
  wire  [          3*SET_W-1:0] blk_set;
  wire                          blk_bank_valid;
  wire  [           BANK_W-1:0] blk_bank;
  wire                          d3_valid;
  wire  [            TRK_W-1:0] d3_id;
  wire                          d3_replay;
  wire                          d3_fail;
  wire  [            WAY_W-1:0] d3_way;
  wire  [                  2:0] d3_snp_op;
  wire                          d3_snp_valid;
  wire  [        NUM_CORES-1:0] d3_snp_tgt;
  wire  [           CORE_W-1:0] d3_owner;
  wire                          d3_need_wbl;
  wire                          d3_data_mem;
  wire                          d3_data_none;
  wire  [                  1:0] d3_grant;
  wire  [                  1:0] d3_status;
  wire                          d3_wb_accept;
  wire                          d3_need_ack;
  wire                          d3_lock;
  logic [         TRACKERS-1:0] lock_valid;
  logic [   TRACKERS*SET_W-1:0] lock_set;
  logic [   TRACKERS*WAY_W-1:0] lock_way;
  logic [      ACK_ENTRIES-1:0] alock_valid;
  logic [ACK_ENTRIES*SET_W-1:0] alock_set;
  logic [ACK_ENTRIES*WAY_W-1:0] alock_way;
  wire                          evb_ins_valid;
  wire  [                 41:0] evb_ins_line;
  wire  [        NUM_CORES-1:0] evb_ins_tgt;
  wire                          evb_ins_owner_e;
  logic [        EVB_CNT_W-1:0] evb_free_count;
  wire  [             SETS-1:0] spec_set_map;
  wire                          cnt_lookup;
  wire                          cnt_evict;
  wire                          cnt_overflow;
  wire                          abr_valid;
  logic [      NUM_CORES*4-1:0] live_map;
  logic [      NUM_CORES*4-1:0] dead_map;
  logic [     NUM_CORES*32-1:0] start_ts;
  logic                         older_wins;
  wire  [        NUM_CORES-1:0] abr_cores;
  wire  [      NUM_CORES*2-1:0] abr_epochs;
  wire  [                  3:0] abr_cause;
  wire  [        NUM_CORES-1:0] abr_false;
  logic                         scr_valid;
  logic                         scr_urgent;
  logic [            SET_W-1:0] scr_set;
  wire                          scr_ready;
  logic                         fl_valid;
  logic [            SET_W-1:0] fl_set;
  logic [            WAY_W-1:0] fl_way;
  wire                          fl_ready;
  wire                          fl_done_valid;
  wire                          fl_done_retry;
  wire                          fl_done_evict;
  wire                          scr_done_valid;
  wire                          scr_done_cancel;
  logic                         pat_valid;
  logic                         pat_urgent;
  logic [            SET_W-1:0] pat_set;
  wire                          pat_ready;
  wire                          pat_done_valid;
  wire                          pat_done_cancel;
  logic                         inj_armed;
  logic [                  6:0] inj_bit0;
  logic [                  6:0] inj_bit1;
  logic                         inj_double;
  logic [                  3:0] inj_way;
  logic                         inj_target;
  wire                          inj_done;
  wire                          ecc_valid;
  wire  [   $clog2(WAYS+1)-1:0] ecc_ce_count;
  wire  [   $clog2(WAYS+1)-1:0] ecc_ue_count;
  wire                          ecc_hard;
  wire  [            SET_W-1:0] ecc_set;
  wire  [            WAY_W-1:0] ecc_ce_way;
  wire  [                  7:0] ecc_ce_syndrome;
  wire  [            WAY_W-1:0] ecc_ue_way;

  // Patrol and injection stay idle unless a test drives them
  initial begin
    pat_valid  = 1'b0;
    pat_urgent = 1'b0;
    pat_set    = '0;
    inj_armed  = 1'b0;
    inj_bit0   = '0;
    inj_bit1   = '0;
    inj_double = 1'b0;
    inj_way    = '0;
    inj_target = 1'b0;
  end

  bhn_dir_pipe #(
      .NUM_CORES  (NUM_CORES),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .SHARER_FMT (SHARER_FMT),
      .TRACKERS   (TRACKERS),
      .EVB_ENTRIES(EVB_ENTRIES),
      .ACK_ENTRIES(ACK_ENTRIES),
      .EVQ_ENTRIES(EVQ_ENTRIES),
      .DIR_BANKS  (DIR_BANKS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .init_row       (init_row),
      .evq_in_valid   (evq_in_valid),
      .evq_in_ready   (evq_in_ready),
      .evq_in_src     (evq_in_src),
      .evq_in_tag     (evq_in_tag),
      .evq_in_addr    (evq_in_addr),
      .rsp_evq_valid  (rsp_evq_valid),
      .rsp_evq_ready  (rsp_evq_ready),
      .rsp_evq_flit   (rsp_evq_flit),
      .iss_valid      (iss_valid),
      .iss_ready      (iss_ready),
      .iss_id         (iss_id),
      .iss_class      (iss_class),
      .iss_src        (iss_src),
      .iss_addr       (iss_addr),
      .blk_set_valid  (blk_set_valid),
      .blk_set        (blk_set),
      .blk_bank_valid (blk_bank_valid),
      .blk_bank       (blk_bank),
      .d3_valid       (d3_valid),
      .d3_id          (d3_id),
      .d3_replay      (d3_replay),
      .d3_fail        (d3_fail),
      .d3_way         (d3_way),
      .d3_snp_op      (d3_snp_op),
      .d3_snp_valid   (d3_snp_valid),
      .d3_snp_tgt     (d3_snp_tgt),
      .d3_owner       (d3_owner),
      .d3_need_wbl    (d3_need_wbl),
      .d3_data_mem    (d3_data_mem),
      .d3_data_none   (d3_data_none),
      .d3_grant       (d3_grant),
      .d3_status      (d3_status),
      .d3_wb_accept   (d3_wb_accept),
      .d3_need_ack    (d3_need_ack),
      .d3_lock        (d3_lock),
      .live_map       (live_map),
      .dead_map       (dead_map),
      .start_ts       (start_ts),
      .older_wins     (older_wins),
      .abr_valid      (abr_valid),
      .abr_cores      (abr_cores),
      .abr_epochs     (abr_epochs),
      .abr_cause      (abr_cause),
      .abr_false      (abr_false),
      .scr_valid      (scr_valid),
      .scr_urgent     (scr_urgent),
      .scr_set        (scr_set),
      .scr_ready      (scr_ready),
      .fl_valid       (fl_valid),
      .fl_set         (fl_set),
      .fl_way         (fl_way),
      .fl_ready       (fl_ready),
      .fl_done_valid  (fl_done_valid),
      .fl_done_retry  (fl_done_retry),
      .fl_done_evict  (fl_done_evict),
      .scr_done_valid (scr_done_valid),
      .scr_done_cancel(scr_done_cancel),
      .pat_valid      (pat_valid),
      .pat_urgent     (pat_urgent),
      .pat_set        (pat_set),
      .pat_ready      (pat_ready),
      .pat_done_valid (pat_done_valid),
      .pat_done_cancel(pat_done_cancel),
      .lock_valid     (lock_valid),
      .lock_set       (lock_set),
      .lock_way       (lock_way),
      .alock_valid    (alock_valid),
      .alock_set      (alock_set),
      .alock_way      (alock_way),
      .evb_ins_valid  (evb_ins_valid),
      .evb_ins_line   (evb_ins_line),
      .evb_ins_tgt    (evb_ins_tgt),
      .evb_ins_owner_e(evb_ins_owner_e),
      .evb_free_count (evb_free_count),
      .spec_set_map   (spec_set_map),
      .cnt_lookup     (cnt_lookup),
      .cnt_evict      (cnt_evict),
      .cnt_overflow   (cnt_overflow),
      .inj_armed      (inj_armed),
      .inj_bit0       (inj_bit0),
      .inj_bit1       (inj_bit1),
      .inj_double     (inj_double),
      .inj_way        (inj_way),
      .inj_target     (inj_target),
      .inj_done       (inj_done),
      .ecc_valid      (ecc_valid),
      .ecc_ce_count   (ecc_ce_count),
      .ecc_ue_count   (ecc_ue_count),
      .ecc_hard       (ecc_hard),
      .ecc_set        (ecc_set),
      .ecc_ce_way     (ecc_ce_way),
      .ecc_ce_syndrome(ecc_ce_syndrome),
      .ecc_ue_way     (ecc_ue_way)
  );

  // Bank write ports
  wire                bank_write[DIR_BANKS];
  wire [   ROW_W-1:0] bank_addr [DIR_BANKS];
  wire [ROW_BITS-1:0] bank_wdata[DIR_BANKS];
  for (genvar b = 0; b < DIR_BANKS; b++) begin : g_watch
    assign bank_write[b] = dut.g_bank[b].u_ram.ce && dut.g_bank[b].u_ram.we;
    assign bank_addr[b]  = dut.g_bank[b].u_ram.addr;
    assign bank_wdata[b] = dut.g_bank[b].u_ram.wdata;
  end
