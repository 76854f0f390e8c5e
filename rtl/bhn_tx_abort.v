// ============================================================================
// bhn_tx_abort.v : pending Aborts and multicast Abort flits
// ============================================================================
`include "bhn_defs.vh"

module bhn_tx_abort #(
    parameter NUM_CORES = 64
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // cores aborted by the slice this cycle, and the records that match the
    // request before its valid and the core Abort are applied
    input  wire [   NUM_CORES-1:0] set_cores,
    input  wire                    set_valid,
    input  wire [   NUM_CORES-1:0] set_match,
    // one-hot core of txc, taken as a core Abort when end_valid is set
    input  wire [   NUM_CORES-1:0] end_cores,
    input  wire                    end_valid,
    input  wire [ 2*NUM_CORES-1:0] set_epochs,
    input  wire [`BHN_CAUSE_W-1:0] set_cause,
    output wire [   NUM_CORES-1:0] pending,
    // Abort flits to egress
    output wire                    snp_abt_valid,
    input  wire                    snp_abt_ready,
    output wire [  `BHN_SNP_W-1:0] snp_abt_flit
);

  // ==========================================================================
  // Pending Aborts by cause and epoch
  // ==========================================================================
  // The slice raises only the causes CONFLICT, CAPACITY, ATOMIC and DMA, so
  // a code is a 2-bit cause index above the epoch. Each of the 16 codes keeps
  // its own core vector, and one flit carries one whole vector.
  localparam CODES = 16;
  localparam [1:0] INDEX_CONFLICT = 2'd0;
  localparam [1:0] INDEX_CAPACITY = 2'd1;
  localparam [1:0] INDEX_ATOMIC = 2'd2;
  localparam [1:0] INDEX_DMA = 2'd3;

  localparam STEPS = $clog2(2 * CODES);

  reg     [CODES*NUM_CORES-1:0] member_reg;
  reg     [CODES*NUM_CORES-1:0] member_next;
  wire    [      NUM_CORES-1:0] set_kept;
  wire    [      NUM_CORES-1:0] set_ended;
  reg     [      NUM_CORES-1:0] code_cores;
  reg     [      NUM_CORES-1:0] epoch_cores;
  reg     [      NUM_CORES-1:0] pending_any;
  reg     [                1:0] set_index;
  reg     [                3:0] epoch_enter;
  reg     [                3:0] epoch_enter_ended;
  reg     [          CODES-1:0] member_any;
  reg     [          CODES-1:0] member_kept;
  reg     [          CODES-1:0] member_kept_ended;

  reg     [          CODES-1:0] grant_reg;
  (* keep *)reg     [          CODES-1:0] grant_copy_reg;
  reg                           any_reg;
  reg     [          CODES-1:0] mask_reg;
  reg     [          CODES-1:0] grant_above;
  reg     [          CODES-1:0] enter;
  reg     [          CODES-1:0] enter_ended;
  reg     [          CODES-1:0] stay;
  reg     [          CODES-1:0] stay_ended;
  wire    [          CODES-1:0] sent;
  wire    [          CODES-1:0] busy_held;
  wire    [          CODES-1:0] busy_held_ended;
  wire    [          CODES-1:0] busy_sent;
  wire    [          CODES-1:0] busy_sent_ended;
  reg     [          CODES-1:0] grant_next;
  reg                           any_next;
  wire    [    CODES*CODES-1:0] rank_held;
  wire    [    CODES*CODES-1:0] rank_sent;
  reg     [      NUM_CORES-1:0] group;
  reg     [                3:0] grant_code;
  wire                          load;

  reg                           out_valid_reg;
  reg     [      NUM_CORES-1:0] out_tgt_reg;
  reg     [   `BHN_CAUSE_W-1:0] out_cause_reg;
  reg     [                1:0] out_epoch_reg;

  integer                       k;
  integer                       c;

  // Any other cause still aborts its cores, whose records have already left
  // the epoch, and is sent as CONFLICT, the cause of an ordinary loser. The
  // engine checker flags such a cause.
  always @(*) begin
    case (set_cause)
      `BHN_CAUSE_CONFLICT: set_index = INDEX_CONFLICT;
      `BHN_CAUSE_CAPACITY: set_index = INDEX_CAPACITY;
      `BHN_CAUSE_ATOMIC:   set_index = INDEX_ATOMIC;
      `BHN_CAUSE_DMA:      set_index = INDEX_DMA;
      default:             set_index = INDEX_CONFLICT;
    endcase
  end

  // Pending cores
  always @(*) begin
    pending_any = {NUM_CORES{1'b0}};
    for (k = 0; k < CODES; k = k + 1) begin
      pending_any = pending_any | member_reg[NUM_CORES*k+:NUM_CORES];
    end
  end

  // ==========================================================================
  // Round robin over busy codes
  // ==========================================================================
  // The grant is found a cycle ahead from the next members and pointer and
  // kept in a register, because its enable clears a whole core vector. The
  // lowest busy code at or above the pointer wins, else the lowest overall.
  // The pointer moves past the winner when a flit is loaded. The grant
  // drives every member bit through the sent clear and the flit select, so
  // the search reads a kept copy of it.
  //
  // The busy codes arrive late, so the search is flat. For every code the
  // rank holds the codes that beat it, found from the pointer alone, and a
  // code wins when it is busy and no code of its rank is.
  function automatic [CODES*CODES-1:0] rank;
    input [CODES-1:0] mask;
    integer code;
    integer other;
    begin
      for (code = 0; code < CODES; code = code + 1) begin
        for (other = 0; other < CODES; other = other + 1) begin
          if (mask[code]) begin
            rank[CODES*code+other] = mask[other] && (other < code);
          end else begin
            rank[CODES*code+other] = mask[other] || (other < code);
          end
        end
      end
    end
  endfunction

  function automatic [CODES-1:0] pick;
    input [CODES-1:0] busy;
    input [CODES*CODES-1:0] beaten_by;
    integer code;
    begin
      for (code = 0; code < CODES; code = code + 1) begin
        pick[code] = busy[code] && !(|(busy & beaten_by[CODES*code+:CODES]));
      end
    end
  endfunction

  always @(*) begin
    group      = {NUM_CORES{1'b0}};
    grant_code = 4'd0;
    for (k = 0; k < CODES; k = k + 1) begin
      group      = group | ({NUM_CORES{grant_reg[k]}} & member_reg[NUM_CORES*k+:NUM_CORES]);
      grant_code = grant_code | ({4{grant_reg[k]}} & k[3:0]);
    end
    grant_above = grant_copy_reg << 1;
    for (k = 0; k < STEPS - 1; k = k + 1) begin
      grant_above = grant_above | (grant_above << (1 << k));
    end
  end

  assign load      = any_reg && (!out_valid_reg || snp_abt_ready);
  assign sent      = {CODES{load}} & grant_reg;
  assign set_ended = set_match & ~end_cores;
  assign set_kept  = ~set_match | end_cores;
  assign rank_held = rank(mask_reg);
  assign rank_sent = rank(grant_above);

  // A new abort of a core replaces whatever it had pending, so the core
  // leaves every other code.
  always @(*) begin
    for (k = 0; k < CODES; k = k + 1) begin
      for (c = 0; c < NUM_CORES; c = c + 1) begin
        code_cores[c] = ({set_index, set_epochs[2*c+:2]} == k[3:0]);
        if (set_cores[c]) begin
          member_next[NUM_CORES*k+c] = code_cores[c];
        end else if (sent[k]) begin
          member_next[NUM_CORES*k+c] = 1'b0;
        end else begin
          member_next[NUM_CORES*k+c] = member_reg[NUM_CORES*k+c];
        end
      end

      // Codes kept, without and with the core Abort
      member_any[k]        = |member_reg[NUM_CORES*k+:NUM_CORES];
      member_kept[k]       = |(member_reg[NUM_CORES*k+:NUM_CORES] & ~set_match);
      member_kept_ended[k] = |(member_reg[NUM_CORES*k+:NUM_CORES] & set_kept);
    end

    // Epochs entered, without and with the core Abort
    for (k = 0; k < 4; k = k + 1) begin
      for (c = 0; c < NUM_CORES; c = c + 1) begin
        epoch_cores[c] = (set_epochs[2*c+:2] == k[1:0]);
      end
      epoch_enter[k]       = |(set_match & epoch_cores);
      epoch_enter_ended[k] = |(set_ended & epoch_cores);
    end

    // The request valid and the cause reach the engine late, so they are
    // applied last to the per-core terms above.
    for (k = 0; k < CODES; k = k + 1) begin
      enter[k]       = set_valid && (set_index == k[3:2]) && epoch_enter[k[1:0]];
      enter_ended[k] = set_valid && (set_index == k[3:2]) && epoch_enter_ended[k[1:0]];
      stay[k]        = set_valid ? member_kept[k] : member_any[k];
      stay_ended[k]  = set_valid ? member_kept_ended[k] : member_any[k];
    end
  end

  // The core Abort and the flit load come late, so the next grant is found
  // for each of their four outcomes and they select one.
  assign busy_held       = enter | stay;
  assign busy_held_ended = enter_ended | stay_ended;
  assign busy_sent       = enter | (stay & ~grant_copy_reg);
  assign busy_sent_ended = enter_ended | (stay_ended & ~grant_copy_reg);

  always @(*) begin
    case ({
      load, end_valid
    })
      2'b00: begin
        grant_next = pick(busy_held, rank_held);
        any_next   = |busy_held;
      end
      2'b01: begin
        grant_next = pick(busy_held_ended, rank_held);
        any_next   = |busy_held_ended;
      end
      2'b10: begin
        grant_next = pick(busy_sent, rank_sent);
        any_next   = |busy_sent;
      end
      default: begin
        grant_next = pick(busy_sent_ended, rank_sent);
        any_next   = |busy_sent_ended;
      end
    endcase
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      member_reg     <= {CODES * NUM_CORES{1'b0}};
      grant_reg      <= {CODES{1'b0}};
      grant_copy_reg <= {CODES{1'b0}};
      any_reg        <= 1'b0;
      mask_reg       <= {CODES{1'b1}};
      out_valid_reg  <= 1'b0;
    end else begin
      member_reg <= member_next;
      grant_reg  <= grant_next;
      grant_copy_reg <= grant_next;
      any_reg    <= any_next;
      if (load) begin
        mask_reg <= grant_above;
      end
      if (load) begin
        out_valid_reg <= 1'b1;
      end else if (snp_abt_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_tgt_reg <= group;
      case (grant_code[3:2])
        INDEX_CONFLICT: out_cause_reg <= `BHN_CAUSE_CONFLICT;
        INDEX_CAPACITY: out_cause_reg <= `BHN_CAUSE_CAPACITY;
        INDEX_ATOMIC:   out_cause_reg <= `BHN_CAUSE_ATOMIC;
        default:        out_cause_reg <= `BHN_CAUSE_DMA;
      endcase
      out_epoch_reg <= grant_code[1:0];
    end
  end

  // A core counts as pending until egress takes its flit, so an AbortAck can
  // only match an Abort that has left the slice.
  assign pending = pending_any | ({NUM_CORES{out_valid_reg}} & out_tgt_reg);

  // ==========================================================================
  // Flit
  // ==========================================================================
  wire [`BHN_TGT_W-1:0] tgt_wide;

  generate
    if (NUM_CORES < `BHN_TGT_W) begin : g_pad
      assign tgt_wide = {{(`BHN_TGT_W - NUM_CORES) {1'b0}}, out_tgt_reg};
    end else begin : g_full
      assign tgt_wide = out_tgt_reg;
    end
  endgenerate

  assign snp_abt_valid                  = out_valid_reg;
  assign snp_abt_flit[`BHN_SNP_OP]      = `BHN_SNP_ABORT;
  assign snp_abt_flit[`BHN_SNP_TGT]     = tgt_wide;
  assign snp_abt_flit[`BHN_SNP_TAG]     = {`BHN_TAG_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_RQ_NODE] = {`BHN_NODE_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_RQ_TAG]  = {`BHN_TAG_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_ADDR]    = {`BHN_ADDR_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_CAUSE]   = out_cause_reg;
  assign snp_abt_flit[`BHN_SNP_EPOCH]   = out_epoch_reg;

endmodule
