// ============================================================================
// bhn_issue_history.sv : tracker lookups now in D1 to D3
// ============================================================================
`include "bhn_defs.vh"

module bhn_issue_history #(
    parameter TRACKERS = 4
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    issue,
    input  wire [            $clog2(TRACKERS)-1:0] iss_id,
    input  wire [                 `BHN_ADDR_W-1:0] iss_addr,
    output reg  [                             3:1] issued,
    output reg  [3:1][       $clog2(TRACKERS)-1:0] issued_id,
    output reg  [3:1][             `BHN_LINE_W-1:0] issued_line
);

  always @(posedge clk) begin
    if (!rst_n) begin
      issued <= 3'b000;
    end else begin
      issued <= {issued[2:1], issue};
    end
    issued_id[1]   <= iss_id;
    issued_id[2]   <= issued_id[1];
    issued_id[3]   <= issued_id[2];
    issued_line[1] <= iss_addr[6+:`BHN_LINE_W];
    issued_line[2] <= issued_line[1];
    issued_line[3] <= issued_line[2];
  end

endmodule
