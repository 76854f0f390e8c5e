// ============================================================================
// bhn_top_chk.sv : abort latency and eviction race checks
// ============================================================================
`include "bhn_defs.vh"

module bhn_top_chk #(
    parameter NUM_CORES = 64,
    parameter TRACKERS  = 64
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            m_snp_valid,
    input logic [                     2:0] m_snp_op,
    input logic [           NUM_CORES-1:0] m_snp_tgt,
    input logic [                     1:0] m_snp_epoch,
    input logic                            m_snp_credit,
    input logic                            abr_valid,
    input logic [           NUM_CORES-1:0] abr_cores,
    input logic [         2*NUM_CORES-1:0] abr_epochs,
    input logic [        `BHN_CAUSE_W-1:0] abr_cause,
    input logic [         4*NUM_CORES-1:0] live_map,
    input logic [           NUM_CORES-1:0] abort_decided,
    input logic [         2*NUM_CORES-1:0] abort_decided_epochs,
    input logic                            evb_ins_valid,
    input logic [         `BHN_LINE_W-1:0] evb_ins_line,
    input logic [            TRACKERS-1:0] ent_valid,
    input logic [            TRACKERS-1:0] ent_in_pipe,
    input logic [`BHN_LINE_W*TRACKERS-1:0] ent_line
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Abort latency from the lookup in D0 to the flit on SNP
  localparam int LATENCY_LIMIT = 12;
  localparam longint D0_TO_D3 = 3;

  // ==========================================================================
  // SNP credits in the egress counter
  // ==========================================================================
  int snp_credits_reg;
  int snp_credits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_credits_reg <= 0;
    end else begin
      snp_credits_reg <= snp_credits_reg + int'(m_snp_credit) - int'(m_snp_valid);
    end
  end

  // A flit on m_snp in this cycle was sent with a credit of the cycle before.
  assign snp_credits = snp_credits_reg - int'(m_snp_valid);

  // ==========================================================================
  // Abort requests waiting for their flit
  // ==========================================================================
  // One record per core. A request for a new epoch replaces the record, and
  // one for the same epoch keeps the older lookup. A record is dropped when
  // the core starts a new transaction, because an abort that had effect
  // leaves before the core can be ACTIVE again. A request that the abort
  // engine ignores (abort_decided low) starts no record, because no Abort
  // will answer it.
  logic   [  NUM_CORES-1:0] wait_valid;
  logic   [            1:0] wait_epoch              [NUM_CORES];
  longint                   wait_d0                 [NUM_CORES];
  logic   [  NUM_CORES-1:0] wait_clean;
  logic   [4*NUM_CORES-1:0] live_map_reg;
  longint                   cycle;
  logic                     latency_violation;
  integer                   abort_latency_worst;
  integer                   abort_latency_worst_all;
  integer                   abort_latency_count;
  integer                   abort_ignored_count;
  logic                     snp_abort;
  logic   [  NUM_CORES-1:0] snp_abort_tgt;
  logic   [            1:0] snp_abort_epoch;

  assign snp_abort       = m_snp_valid && m_snp_op == `BHN_SNP_ABORT;
  assign snp_abort_tgt   = m_snp_tgt;
  assign snp_abort_epoch = m_snp_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle                   <= 0;
      wait_valid              <= '0;
      wait_clean              <= '0;
      live_map_reg            <= '0;
      abort_latency_worst     <= 0;
      abort_latency_worst_all <= 0;
      abort_latency_count     <= 0;
      abort_ignored_count     <= 0;
      latency_violation       <= 1'b0;
    end else begin
      automatic int   worst = abort_latency_worst;
      automatic int   worst_all = abort_latency_worst_all;
      automatic int   count = abort_latency_count;
      automatic int   ignored = abort_ignored_count;
      automatic logic violation = 1'b0;

      cycle        <= cycle + 1;
      live_map_reg <= live_map;

      for (int core = 0; core < NUM_CORES; core++) begin
        automatic logic matched;
        automatic logic started;

        matched = snp_abort && snp_abort_tgt[core] && wait_valid[core] &&
            snp_abort_epoch == wait_epoch[core];
        started = |(live_map[4*core+:4] & ~live_map_reg[4*core+:4]);

        // Abort measured against its request
        if (matched) begin
          automatic int latency = int'(cycle - wait_d0[core]);
          count++;
          if (latency > worst_all) worst_all = latency;
          if (wait_clean[core]) begin
            if (latency > worst) worst = latency;
            if (latency > LATENCY_LIMIT) violation = 1'b1;
          end
          wait_valid[core] <= 1'b0;
        end else if (started) begin
          wait_valid[core] <= 1'b0;
        end else if (wait_valid[core]) begin
          // Backpressure or another Abort ahead waives the limit.
          if (snp_credits <= 0 || (snp_abort && !snp_abort_tgt[core])) begin
            wait_clean[core] <= 1'b0;
          end
        end

        // New request unless ignored
        if (abr_valid && abr_cores[core] && !abort_decided[core]) begin
          ignored++;
        end else if (abr_valid && abr_cores[core] &&
                     !(wait_valid[core] && !matched && !started &&
                       wait_epoch[core] == abr_epochs[2*core+:2])) begin
          wait_valid[core] <= 1'b1;
          wait_epoch[core] <= abr_epochs[2*core+:2];
          wait_d0[core]    <= cycle - D0_TO_D3;
          wait_clean[core] <= (snp_credits > 0);
        end
      end

      abort_latency_worst     <= worst;
      abort_latency_worst_all <= worst_all;
      abort_latency_count     <= count;
      abort_ignored_count     <= ignored;
      latency_violation       <= violation;
    end
  end

  a_abort_latency :
  assert property (!latency_violation);

  a_abort_latency_worst :
  assert property (abort_latency_worst <= LATENCY_LIMIT);

  // ==========================================================================
  // Aborts that took effect
  // ==========================================================================
  // These are timed from their lookup's D0. A record starts where the abort
  // engine accepts a request, so a request for an epoch that has already
  // ended starts nothing.
  logic [NUM_CORES-1:0] decided_valid;
  logic [NUM_CORES-1:0] decided_clean;
  logic [          1:0] decided_epoch [NUM_CORES];
  int                   decided_age   [NUM_CORES];
  logic [NUM_CORES-1:0] decided_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_valid <= '0;
      decided_clean <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (abort_decided[core] && !(decided_valid[core] &&
                                     decided_epoch[core] == abort_decided_epochs[2*core+:2])) begin
          decided_valid[core] <= 1'b1;
          decided_clean[core] <= (snp_credits > 0);
          decided_epoch[core] <= abort_decided_epochs[2*core+:2];
          decided_age[core]   <= int'(D0_TO_D3) + 1;
        end else if (decided_valid[core]) begin
          if (snp_abort && snp_abort_tgt[core] && snp_abort_epoch == decided_epoch[core]) begin
            decided_valid[core] <= 1'b0;
          end
          if (snp_credits <= 0 || (snp_abort && !snp_abort_tgt[core])) begin
            decided_clean[core] <= 1'b0;
          end
          decided_age[core] <= decided_age[core] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      decided_late[core] = decided_valid[core] && decided_clean[core] &&
          (decided_age[core] > LATENCY_LIMIT);
    end
  end

  a_abort_decided_latency :
  assert property (decided_late == '0);

  // ==========================================================================
  // Atomics behind slice aborts
  // ==========================================================================
  // A lookup sees in D1 every slice abort taken three or more cycles before
  // its own D3, and an atomic behind a nearer one looks up again. An ATOMIC
  // request therefore never follows a slice abort of its core by one or two
  // cycles, which would answer the atomic Comp FAIL under another cause.
  localparam [`BHN_CAUSE_W-1:0] CAUSE_ATOMIC = `BHN_CAUSE_ATOMIC;

  logic [NUM_CORES-1:0] decided_1;
  logic [NUM_CORES-1:0] decided_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_1 <= '0;
      decided_2 <= '0;
    end else begin
      decided_1 <= abort_decided;
      decided_2 <= decided_1;
    end
  end

  a_atomic_not_behind_abort :
  assert property (
      abr_valid && (abr_cause == CAUSE_ATOMIC) |-> (abr_cores & (decided_1 | decided_2)) == '0)
  else $error("ATOMIC abort requested for a core that a slice abort has just ended");

  c_abort_ignored :
  cover property (abr_valid && ((abr_cores & ~abort_decided) != '0));

  // ==========================================================================
  // Victims in flight
  // ==========================================================================
  logic [TRACKERS-1:0] victim_in_flight;

  always_comb begin
    for (int entry = 0; entry < TRACKERS; entry++) begin
      victim_in_flight[entry] = ent_valid[entry] && ent_in_pipe[entry] &&
          (ent_line[entry*`BHN_LINE_W+:`BHN_LINE_W] == evb_ins_line);
    end
  end

  a_victim_not_in_flight :
  assert property (evb_ins_valid |-> victim_in_flight == '0);

endmodule

bind bhn_top bhn_top_chk #(
    .NUM_CORES(NUM_CORES),
    .TRACKERS (TRACKERS)
) u_top_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_snp_valid         (m_snp_valid),
    .m_snp_op            (m_snp_flit[`BHN_SNP_OP]),
    .m_snp_tgt           (m_snp_flit[3+:NUM_CORES]),
    .m_snp_epoch         (m_snp_flit[`BHN_SNP_EPOCH]),
    .m_snp_credit        (m_snp_credit),
    .abr_valid           (abr_valid),
    .abr_cores           (abr_cores),
    .abr_epochs          (abr_epochs),
    .abr_cause           (abr_cause),
    .live_map            (live_map),
    .abort_decided       (u_tx_engine.slice_abort),
    .abort_decided_epochs(u_tx_engine.slice_abort_epochs),
    .evb_ins_valid       (evb_ins_valid),
    .evb_ins_line        (evb_ins_line),
    .ent_valid           (u_tracker.ent_valid),
    .ent_in_pipe         (u_tracker.ent_in_pipe),
    .ent_line            (u_tracker.ent_line)
);
