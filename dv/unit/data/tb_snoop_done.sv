// ============================================================================
// tb_snoop_done.sv : snoop completion fairness under a completion stream
// ============================================================================
`include "bhn_defs.vh"
module tb;

  parameter NUM_CORES = 8;
  parameter TRACKERS = 24;
  parameter EVB_ENTRIES = 4;
  parameter WBB_LINES = 8;
  parameter STREAM_CYCLES = 400;
  localparam WATCHDOG = 0;

  localparam CORE_W = $clog2(NUM_CORES);
  localparam TRK_W = $clog2(TRACKERS);
  localparam EVB_W = $clog2(EVB_ENTRIES);
  localparam WBB_W = $clog2(WBB_LINES);
  localparam LINE_W = `BHN_LINE_W;
  localparam HIGH = TRACKERS - 1;
  localparam LOW = TRACKERS - 1;
  localparam DIRTY_GROUP = LOW / 2;

  // A SnpResp enters a register, the count reaches zero a cycle later and
  // the done pulse follows the pick by one cycle.
  localparam DONE_BOUND = TRACKERS + 2;

  `include "data_clock.svh"

  // ==========================================================================
  // Unit wiring
  // ==========================================================================
  logic                             snp_cmd_valid = 1'b0;
  logic                             snp_cmd_ready;
  logic [                TRK_W-1:0] snp_cmd_id;
  logic [        `BHN_SNP_OP_W-1:0] snp_cmd_op;
  logic [            NUM_CORES-1:0] snp_cmd_tgt;
  logic [          `BHN_ADDR_W-1:0] snp_cmd_addr;
  logic [               CORE_W-1:0] snp_cmd_rq_node;
  logic [           `BHN_TAG_W-1:0] snp_cmd_rq_tag;
  logic                             snp_cmd_dirty_ok;
  logic                             snp_done_valid;
  logic [                TRK_W-1:0] snp_done_id;
  logic                             snp_done_fwd;
  logic                             snp_done_dirty;
  logic                             sresp_valid = 1'b0;
  logic [           `BHN_RSP_W-1:0] sresp_flit;
  logic                             dat_done_valid = 1'b0;
  logic [           `BHN_TAG_W-1:0] dat_done_tag;
  logic                             snp_snp_valid;
  logic                             snp_snp_ready = 1'b1;
  logic [           `BHN_SNP_W-1:0] snp_snp_flit;
  logic [$clog2(EVB_ENTRIES+1)-1:0] evb_free_count;
  logic [          EVB_ENTRIES-1:0] evb_valid;
  logic [   EVB_ENTRIES*LINE_W-1:0] evb_line;
  logic                             evb_new_valid;
  logic [                EVB_W-1:0] evb_new_id;
  logic [               LINE_W-1:0] evb_new_line;
  logic                             evb_end_valid;
  logic [                EVB_W-1:0] evb_end_id;
  logic                             evb_wbl_req_valid;
  logic [               LINE_W-1:0] evb_wbl_req_line;
  logic                             evb_wbl_rel_valid;
  logic [                WBB_W-1:0] evb_wbl_rel_idx;
  logic                             evb_steer_valid;
  logic [           `BHN_TAG_W-1:0] evb_steer_tag;
  logic [                WBB_W-1:0] evb_steer_wbl;
  logic                             snoop_err_valid;
  logic [                      3:0] snoop_err_code;
  logic [                      5:0] snoop_err_node;
  logic [                      1:0] snoop_err_chan;
  logic [          `BHN_ADDR_W-1:0] snoop_err_addr;

  // No eviction buffer inserts, write-back lines always granted
  wire                 evb_ins_valid     = 1'b0;
  wire [LINE_W-1:0]    evb_ins_line      = '0;
  wire [NUM_CORES-1:0] evb_ins_tgt       = '0;
  wire                 evb_ins_owner_e   = 1'b0;
  wire                 evb_wbl_req_ready = 1'b1;
  wire [WBB_W-1:0]     evb_wbl_idx       = '0;

  `include "snoop_dut.svh"

  // ==========================================================================
  // Snoop commands, one per cycle
  // ==========================================================================
  typedef struct {
    int id;
    bit dirty;
  } command_t;

  command_t command_q   [$];
  bit   plan_dirty[TRACKERS];
  bit   hold_rsp  [TRACKERS];
  int   done_count[TRACKERS];
  int   sent_count[TRACKERS];

  always @(posedge clk) begin
    if (snp_cmd_valid && snp_cmd_ready) begin
      sent_count[snp_cmd_id]++;
      void'(command_q.pop_front());
    end
    #1;
    snp_cmd_valid = rst_n && (command_q.size() != 0);
    if (snp_cmd_valid) begin
      plan_dirty[command_q[0].id] = command_q[0].dirty;
      snp_cmd_id = command_q[0].id[TRK_W-1:0];
      snp_cmd_op = `BHN_SNP_INV;
      snp_cmd_tgt = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << (command_q[0].id % NUM_CORES);
      snp_cmd_addr = {36'(command_q[0].id), 12'h0c0};
      snp_cmd_rq_node = '0;
      snp_cmd_rq_tag = '0;
      snp_cmd_dirty_ok = command_q[0].dirty;
    end
  end

  // ==========================================================================
  // Core answers and dirty data
  // ==========================================================================
  // Each snoop has one target. A held answer waits in its own list until the
  // sequence releases it.
  int rsp_q[$];
  int held_q[$];
  int dat_q[$];
  int high_rsp_cycle = -1;

  function automatic logic [`BHN_RSP_W-1:0] snp_resp(input int tag, input bit dirty);
    logic [`BHN_RSP_W-1:0] flit;
    flit                 = '0;
    flit[`BHN_RSP_OP]    = `BHN_RSP_SNP_RESP;
    flit[`BHN_RSP_NODE]  = 6'(tag % NUM_CORES);
    flit[`BHN_RSP_TAG]   = tag[7:0];
    flit[`BHN_RSP_STATE] = `BHN_CS_I;
    flit[`BHN_RSP_DIRTY] = dirty;
    return flit;
  endfunction

  always @(posedge clk) begin
    if (rst_n && snp_snp_valid && snp_snp_ready) begin
      automatic int tag = snp_snp_flit[`BHN_SNP_TAG];
      if (hold_rsp[tag]) held_q.push_back(tag);
      else rsp_q.push_back(tag);
    end
    #1;
    sresp_valid    = 1'b0;
    dat_done_valid = 1'b0;
    if (rst_n && rsp_q.size() != 0) begin
      automatic int tag = rsp_q.pop_front();
      sresp_valid = 1'b1;
      sresp_flit  = snp_resp(tag, plan_dirty[tag]);
      if (tag == HIGH) high_rsp_cycle = cycle;
    end
    if (rst_n && dat_q.size() != 0) begin
      dat_done_valid = 1'b1;
      dat_done_tag   = 8'(dat_q.pop_front());
    end
  end

  // ==========================================================================
  // Completions
  // ==========================================================================
  // While the stream runs, every finished low snoop is issued again at once.
  bit streaming = 1'b0;
  int high_done_cycle = -1;
  int low_reports = 0;

  always @(posedge clk) begin
    if (rst_n && snp_done_valid) begin
      done_count[snp_done_id]++;
      if (snp_done_dirty != plan_dirty[snp_done_id]) begin
        fail($sformatf("snoop %0d: dirty %0d", snp_done_id, snp_done_dirty));
      end
      if (snp_done_fwd)
        fail($sformatf("snoop %0d: forward without a forwarding answer", snp_done_id));
      if (snp_done_id == HIGH) begin
        high_done_cycle = cycle;
      end else if (streaming) begin
        command_q.push_back('{id: snp_done_id, dirty: 1'b0});
      end
      if (high_rsp_cycle >= 0 && high_done_cycle < 0) low_reports++;
    end
    if (rst_n && snoop_err_valid) fail("unexpected response logged");
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Half of the low snoops are answered dirty and then wait for their data,
    // the other half and the high one wait for their answers.
    for (int id = 0; id < TRACKERS; id++) begin
      hold_rsp[id] = (id >= DIRTY_GROUP);
      command_q.push_back('{id: id, dirty: (id < DIRTY_GROUP)});
    end
    while (command_q.size() != 0 || rsp_q.size() != 0 || held_q.size() != TRACKERS - DIRTY_GROUP)
    @(posedge clk);
    repeat (4) @(posedge clk);
    if (snp_done_valid || u_snoop.complete != '0) fail("a snoop finished before the stream");

    // The high snoop finishes first. Answers and data then finish two low
    // snoops a cycle until the backlog is built, and the reissued low
    // snoops keep one finishing every cycle after that.
    streaming = 1'b1;
    foreach (hold_rsp[id]) hold_rsp[id] = 1'b0;
    held_q.sort();
    rsp_q.push_back(HIGH);
    foreach (held_q[i]) if (held_q[i] != HIGH) rsp_q.push_back(held_q[i]);
    held_q.delete();
    for (int id = 0; id < DIRTY_GROUP; id++) dat_q.push_back(id);

    repeat (STREAM_CYCLES) begin
      @(posedge clk);
      if (high_done_cycle >= 0) break;
    end

    if (high_done_cycle < 0) begin
      fail($sformatf("high snoop not reported %0d cycles after its answer", cycle - high_rsp_cycle
           ));
    end else if (high_done_cycle - high_rsp_cycle > DONE_BOUND) begin
      fail($sformatf(
           "high snoop reported %0d cycles after its answer, bound %0d",
           high_done_cycle - high_rsp_cycle,
           DONE_BOUND
           ));
    end
    $display("high snoop answered at %0d, reported at %0d, %0d low snoops reported meanwhile",
             high_rsp_cycle, high_done_cycle, low_reports);
    if (low_reports < TRACKERS / 2) fail("the completion stream was too thin to compete");

    // Drain and count
    streaming = 1'b0;
    repeat (200) @(posedge clk);
    for (int id = 0; id < TRACKERS; id++) begin
      if (done_count[id] != sent_count[id]) begin
        fail($sformatf("snoop %0d: %0d issued, %0d reported", id, sent_count[id], done_count[id]));
      end
    end
    if (u_snoop.active_reg != '0) fail("snoops still active after the drain");

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
