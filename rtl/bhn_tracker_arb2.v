// ============================================================================
// bhn_tracker_arb2.v : two-level round-robin arbiter for wide request sets
// ============================================================================
module bhn_tracker_arb2 #(
    parameter N     = 64,
    parameter GROUP = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant,
    output wire         any
);

  genvar g;

  generate
    if (N <= 2 * GROUP) begin : g_flat

      bhn_tracker_arb #(
          .N(N)
      ) u_arb (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (req),
          .advance(advance),
          .grant  (grant),
          .any    (any)
      );

    end else begin : g_two_level

      // ======================================================================
      // Groups
      // ======================================================================
      // Each group keeps its own pointer and a second arbiter takes turns
      // among the groups that ask, so every search is a few bits wide. A
      // waiting requester is still served within N grants.
      localparam GROUPS = (N + GROUP - 1) / GROUP;
      localparam PAD = GROUPS * GROUP - N;

      wire [GROUPS*GROUP-1:0] req_pad;
      wire [GROUPS*GROUP-1:0] local_grant;
      wire [GROUPS*GROUP-1:0] grant_pad;
      wire [      GROUPS-1:0] group_any;
      wire [      GROUPS-1:0] group_grant;

      if (PAD > 0) begin : g_pad
        assign req_pad = {{PAD{1'b0}}, req};
      end else begin : g_nopad
        assign req_pad = req;
      end

      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        bhn_tracker_arb #(
            .N(GROUP)
        ) u_local (
            .clk    (clk),
            .rst_n  (rst_n),
            .req    (req_pad[g*GROUP+:GROUP]),
            .advance(advance && group_grant[g]),
            .grant  (local_grant[g*GROUP+:GROUP]),
            .any    (group_any[g])
        );

        assign grant_pad[g*GROUP+:GROUP] = local_grant[g*GROUP+:GROUP] & {GROUP{group_grant[g]}};
      end

      bhn_tracker_arb #(
          .N(GROUPS)
      ) u_group (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (group_any),
          .advance(advance),
          .grant  (group_grant),
          .any    (any)
      );

      assign grant = grant_pad[N-1:0];

      // Pad positions never request, so their grants stay low.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [GROUPS*GROUP-1:0] unused_grant = grant_pad;
      /* verilator lint_on UNUSEDSIGNAL */

    end
  endgenerate

endmodule
