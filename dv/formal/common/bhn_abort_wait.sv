// ============================================================================
// bhn_abort_wait.sv : Aborts decided and not yet on SNP
// ============================================================================
`include "bhn_defs.vh"

module bhn_abort_wait #(
    parameter NUM_CORES = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [  NUM_CORES-1:0] decided,
    input  wire [2*NUM_CORES-1:0] decided_epochs,
    input  wire                   m_snp_valid,
    input  wire [ `BHN_SNP_W-1:0] m_snp_flit,
    input  wire                   snp_starved,
    output reg  [  NUM_CORES-1:0] late,
    output reg  [  NUM_CORES-1:0] young
);

  // The limit counts from the deciding lookup's D0.
  localparam LIMIT    = 12;
  localparam D0_TO_D3 = 3;
  localparam AGE_W    = 5;

  // ==========================================================================
  // One record per core
  // ==========================================================================
  // A record starts where a lookup's request takes effect. A later request
  // for the same epoch leaves the record alone. Credit starvation or another
  // Abort sent first waives the limit for the record.
  wire                 snp_abort        = m_snp_valid && (m_snp_flit[`BHN_SNP_OP] == `BHN_SNP_ABORT);
  wire [NUM_CORES-1:0] snp_abort_target = m_snp_flit[3+:NUM_CORES];
  wire [          1:0] snp_abort_epoch  = m_snp_flit[`BHN_SNP_EPOCH];

  reg  [NUM_CORES-1:0] wait_valid;
  reg  [NUM_CORES-1:0] wait_clean;
  reg  [          1:0] wait_epoch       [0:NUM_CORES-1];
  reg  [    AGE_W-1:0] wait_age         [0:NUM_CORES-1];

  integer core;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid <= {NUM_CORES{1'b0}};
      wait_clean <= {NUM_CORES{1'b0}};
    end else begin
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (decided[core] &&
            !(wait_valid[core] && (wait_epoch[core] == decided_epochs[2*core+:2]))) begin
          wait_valid[core] <= 1'b1;
          wait_clean[core] <= !snp_starved;
          wait_epoch[core] <= decided_epochs[2*core+:2];
          wait_age[core]   <= D0_TO_D3 + 1;
        end else if (wait_valid[core]) begin
          if (snp_abort && snp_abort_target[core] && (snp_abort_epoch == wait_epoch[core])) begin
            wait_valid[core] <= 1'b0;
          end
          if (snp_starved || (snp_abort && !snp_abort_target[core])) begin
            wait_clean[core] <= 1'b0;
          end
          if (wait_age[core] != {AGE_W{1'b1}}) wait_age[core] <= wait_age[core] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Records late or before D3
  // ==========================================================================
  always @(*) begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      late[core]  = wait_valid[core] && wait_clean[core] && (wait_age[core] > LIMIT);
      young[core] = wait_valid[core] && (wait_age[core] <= D0_TO_D3);
    end
  end

endmodule
