// ============================================================================
// bhn_tracker_alloc.v : places, request queue, reservations and credit grants
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_alloc #(
    parameter NUM_CORES     = 64,
    parameter TRACKERS      = 64,
    parameter RQ_ENTRIES    = 64,
    parameter GRANT_COUNT_W = 8,
    parameter RETRY_DEPTH   = 4,
    parameter DMA_ENTRIES   = 4
) (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // requests and credit returns
    input  wire                                                     trk_req_valid,
    output wire                                                     trk_req_ready,
    input  wire [                                    `BHN_RC_W-1:0] trk_req_class,
    input  wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] trk_req_src,
    input  wire [                                    NUM_CORES-1:0] trk_req_src_hot,
    input  wire [                                   `BHN_TAG_W-1:0] trk_req_tag,
    input  wire [                                  `BHN_ADDR_W-1:0] trk_req_addr,
    input  wire                                                     trk_req_granted,
    input  wire [                                              2:0] trk_req_atomic_op,
    input  wire                                                     dma_req_valid,
    output wire                                                     dma_req_ready,
    input  wire                                                     dma_req_write,
    input  wire                                                     dma_req_full,
    input  wire [((DMA_ENTRIES > 1) ? $clog2(DMA_ENTRIES) : 1)-1:0] dma_req_entry,
    input  wire [                                  `BHN_ADDR_W-1:0] dma_req_addr,
    input  wire                                                     crt_valid,
    output wire                                                     crt_ready,
    input  wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] crt_src,
    // an error event of that kind still waits to be logged
    input  wire                                                     req_err_busy,
    input  wire                                                     crt_err_busy,
    // entries
    input  wire [                                     TRACKERS-1:0] ent_valid,
    input  wire                                                     ret_fire,
    // entries retiring this cycle
    input  wire [                                     TRACKERS-1:0] ret_vec,
    output wire                                                     alloc_fire,
    output reg  [                                     TRACKERS-1:0] alloc_vec,
    output reg  [                                     TRACKERS-1:0] free_pick,
    output wire [                                    `BHN_RC_W-1:0] alloc_class,
    output wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] alloc_src,
    output wire [                                   `BHN_TAG_W-1:0] alloc_tag,
    output wire [                                  `BHN_ADDR_W-1:0] alloc_addr,
    output wire [                                              2:0] alloc_aop,
    // line of each allocation source and its select, for the hazard search
    output wire [                                `BHN_LINE_W*3-1:0] alloc_lines,
    output wire [                                              2:0] alloc_selects,
    // answers without a tracker
    output wire                                                     ans_valid,
    input  wire                                                     ans_pop,
    output wire [                                `BHN_RSP_OP_W-1:0] ans_op,
    output wire [                                `BHN_STATUS_W-1:0] ans_status,
    output wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ans_src,
    output wire [                                   `BHN_TAG_W-1:0] ans_tag,
    output wire [                                  `BHN_ADDR_W-1:0] ans_addr,
    // credit grants
    output wire                                                     grant_valid,
    input  wire                                                     grant_pop,
    output wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] grant_core,
    // errors and counters
    output wire                                                     req_error,
    output wire [                                              3:0] req_error_code,
    output wire                                                     crt_error,
    output wire                                                     cnt_retry,
    // state for the bound checker
    output wire [            $clog2(TRACKERS + RQ_ENTRIES + 1)-1:0] free_count,
    output wire [            $clog2(TRACKERS + RQ_ENTRIES + 1)-1:0] res_total,
    output wire [                       $clog2(RQ_ENTRIES + 1)-1:0] queue_count,
    output wire                                                     queue_push,
    output wire                                                     queue_pop,
    output wire                                                     queue_full,
    output wire                                                     retry,
    output wire                                                     open_to_all,
    output wire                                                     answer,
    output wire                                                     rq_full,
    output wire                                                     gq_head_valid,
    output wire [                                GRANT_COUNT_W-1:0] gq_head_count,
    output wire                                                     gq_owe_saturated,
    output wire                                                     gq_head_dma,
    output wire                                                     dma_take,
    output wire                                                     dma_refuse,
    output wire                                                     dma_owe,
    output wire                                                     dma_queued,
    output wire                                                     dma_reserved
);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam DMA_W = (DMA_ENTRIES > 1) ? $clog2(DMA_ENTRIES) : 1;
  localparam GQ_CNT_W = $clog2(NUM_CORES + 1);
  localparam PREFIX_STEPS = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam RES_W = $clog2(TRACKERS + RQ_ENTRIES + 1);
  localparam integer PLACE_TOTAL = TRACKERS + RQ_ENTRIES;
  localparam [RES_W-1:0] PLACE_COUNT = PLACE_TOTAL[RES_W-1:0];
  localparam [RES_W-1:0] RES_ONE = 1;
  localparam [RES_W-1:0] RES_TWO = 2;

  // Answer queue entry of operation, status, source, tag and address
  localparam RQ_W = `BHN_RSP_OP_W + `BHN_STATUS_W + CORE_W + `BHN_TAG_W + `BHN_ADDR_W;
  localparam RQ_CNT_W = $clog2(RETRY_DEPTH + 2);

  // Request queue entry, low bits first: address, tag, source, class and
  // atomic operation. A DMA request names its entry in the tag.
  localparam Q_ADDR = 0;
  localparam Q_TAG = Q_ADDR + `BHN_ADDR_W;
  localparam Q_SRC = Q_TAG + `BHN_TAG_W;
  localparam Q_CLASS = Q_SRC + CORE_W;
  localparam Q_ATOMIC = Q_CLASS + `BHN_RC_W;
  localparam Q_W = Q_ATOMIC + 3;
  localparam QUEUE_CNT_W = $clog2(RQ_ENTRIES + 1);
  localparam [QUEUE_CNT_W-1:0] QUEUE_ONE = 1;

  reg     [        RES_W-1:0] place_free_reg;
  reg     [        RES_W-1:0] res_total_reg;
  reg                         unreserved_free_reg;
  reg     [    NUM_CORES-1:0] res_held_reg;
  reg     [    NUM_CORES-1:0] res_many_reg;
  reg     [    NUM_CORES-1:0] res_held_next;
  reg     [    NUM_CORES-1:0] res_many_next;
  reg     [    NUM_CORES-1:0] res_up;
  reg     [    NUM_CORES-1:0] res_use;
  reg     [    NUM_CORES-1:0] res_return;
  reg     [  2*NUM_CORES-1:0] res_step;
  reg     [        RES_W-1:0] core_option;
  reg     [             15:0] free_after;
  reg     [              3:0] core_held;
  reg     [              3:0] core_many;
  reg     [              1:0] place_step;
  reg     [              1:0] total_step;
  reg     [        RES_W-1:0] res_count_reg       [0:NUM_CORES-1];
  reg     [     RQ_CNT_W-1:0] retry_pending_reg;
  reg                         owe_core_reg;
  reg     [       CORE_W-1:0] owe_place_reg;
  reg                         dma_turn_reg;
  reg                         dma_owe_reg;
  reg                         dma_queued_reg;
  reg                         dma_res_reg;
  reg                         dma_join_reg;
  reg     [     GQ_CNT_W-1:0] dma_ahead_reg;
  reg                         cnt_retry_reg;
  reg     [`BHN_RSP_OP_W-1:0] answer_op;
  reg     [`BHN_STATUS_W-1:0] answer_status;
  wire                        accept;
  wire                        dma_room;
  wire                        dma_go;
  wire                        dma_use;
  wire                        dma_grant;
  wire                        admit_any;
  wire    [          Q_W-1:0] new_request;
  reg     [          Q_W-1:0] dma_request_reg;
  reg                         queue_select_reg;
  reg                         dma_select_reg;
  reg                         core_select_reg;
  wire                        queue_select_next;
  wire    [          Q_W-1:0] core_request;
  wire    [          Q_W-1:0] alloc_entry;
  reg     [   `BHN_TAG_W-1:0] dma_tag;
  reg     [    `BHN_RC_W-1:0] dma_class;
  wire                        admit;
  wire                        direct;
  wire                        tracker_free;
  reg                         tracker_free_reg;
  wire                        queue_head_valid;
  wire    [          Q_W-1:0] queue_head;
  wire                        supported;
  wire                        unreserved_free;
  wire                        holds_grant;
  wire                        use_reservation;
  wire                        retry_sent;
  wire                        crt_take;
  wire                        crt_use;
  wire                        gq_empty;
  wire    [     GQ_CNT_W-1:0] gq_count;
  wire                        gq_queue_valid;
  wire    [       CORE_W-1:0] gq_queue_place;
  wire    [GRANT_COUNT_W-1:0] gq_queue_count;
  wire                        gq_take;
  wire                        dma_first;
  wire                        grant_fire;
  wire                        grant_ready;
  reg                         grant_hold_reg;
  wire                        gf_full;
  wire                        gf_empty;
  wire                        rq_empty;
  wire    [         RQ_W-1:0] rq_head;
  wire    [`BHN_RSP_OP_W-1:0] rq_op;

  integer                     c;
  integer                     p;
  integer                     t;

  // ==========================================================================
  // Allocate, retry or answer
  // ==========================================================================
  assign supported = (trk_req_class == `BHN_RC_READ_SHARED) ||
      (trk_req_class == `BHN_RC_READ_UNIQUE) || (trk_req_class == `BHN_RC_UPGRADE) ||
      (trk_req_class == `BHN_RC_WRITE_BACK) || (trk_req_class == `BHN_RC_WRITE_CLEAN) ||
      (trk_req_class == `BHN_RC_TX_READ_SH) || (trk_req_class == `BHN_RC_TX_READ_UN) ||
      (trk_req_class == `BHN_RC_TX_REG_READ) || (trk_req_class == `BHN_RC_TX_REG_WRITE) ||
      (trk_req_class == `BHN_RC_ATOMIC);
  assign unreserved_free = unreserved_free_reg;
  // The source's reservation is read through its one-hot copy, so the
  // admission waits for no decode or selection by the core number.
  assign holds_grant = |(res_held_reg & trk_req_src_hot);
  assign accept = trk_req_valid && trk_req_ready;
  assign trk_req_ready = !rq_full && !req_err_busy && !dma_go && !grant_hold_reg;

  assign open_to_all = unreserved_free && gq_empty && (retry_pending_reg == {RQ_CNT_W{1'b0}}) &&
      !dma_owe_reg && !dma_queued_reg;
  assign admit = accept && supported && (trk_req_granted ? holds_grant : open_to_all);
  assign use_reservation = accept && trk_req_granted && holds_grant;
  assign retry = accept && supported && !trk_req_granted && !open_to_all;
  assign req_error = accept && (!supported || (trk_req_granted && !holds_grant));
  assign req_error_code = supported ? `BHN_ERR_BAD_CREDIT : `BHN_ERR_NOT_SUPPORT;
  assign answer = accept && !admit;

  // ==========================================================================
  // DMA requests
  // ==========================================================================
  // The DMA port takes a place as a core request without a grant does. When
  // it finds none it waits once beside the grant queue, and its held request
  // is taken with the reservation made for it. Its turns with REQ come from
  // registers alone, which keeps both valids off the hazard search path.
  assign dma_room = dma_res_reg || open_to_all;
  assign dma_go = dma_turn_reg && dma_room;
  assign dma_req_ready = dma_go;
  assign dma_take = dma_req_valid && dma_go;
  assign dma_refuse = dma_req_valid && dma_turn_reg && !dma_room;
  assign dma_owe = dma_owe_reg && !retry_sent;
  assign dma_use = dma_take && dma_res_reg;
  assign admit_any = admit || dma_take;

  // Turn, debt and reservation
  always @(posedge clk) begin
    if (!rst_n) begin
      dma_turn_reg   <= 1'b0;
      dma_owe_reg    <= 1'b0;
      dma_queued_reg <= 1'b0;
      dma_res_reg    <= 1'b0;
    end else begin
      dma_turn_reg <= dma_req_valid && !dma_take;
      if (dma_owe) begin
        dma_owe_reg <= 1'b0;
      end else if (dma_refuse && !dma_queued_reg) begin
        dma_owe_reg <= 1'b1;
      end
      if (dma_owe) begin
        dma_queued_reg <= 1'b1;
      end else if (dma_grant) begin
        dma_queued_reg <= 1'b0;
      end
      if (dma_grant) begin
        dma_res_reg <= 1'b1;
      end else if (dma_use) begin
        dma_res_reg <= 1'b0;
      end
    end
  end

  // Request fields
  always @(*) begin
    dma_tag            = {`BHN_TAG_W{1'b0}};
    dma_tag[DMA_W-1:0] = dma_req_entry;
    dma_class          = dma_req_write ? `BHN_RC_DMA_WRITE : `BHN_RC_DMA_READ;
  end

  // The DMA fields reach the hazard search from a copy taken one cycle
  // earlier. It matches the port's request whenever dma_go is set, because
  // the turn needs a request that waited a cycle and the port holds a waiting
  // request unchanged.
  always @(posedge clk) begin
    dma_request_reg <= {{2'b00, dma_req_full}, dma_class, {CORE_W{1'b0}}, dma_tag, dma_req_addr};
  end

  // Answer to a refused request
  always @(*) begin
    if (!supported) begin
      answer_op     = `BHN_RSP_COMP;
      answer_status = `BHN_ST_NOTSUP;
    end else if (trk_req_granted) begin
      answer_op     = `BHN_RSP_COMP;
      answer_status = `BHN_ST_ERR;
    end else begin
      answer_op     = `BHN_RSP_RETRY_ACK;
      answer_status = `BHN_ST_OK;
    end
  end

  // ==========================================================================
  // Request queue and tracker allocation
  // ==========================================================================
  // A place is a tracker or a queue entry, so an admitted request always
  // finds room. A new request goes straight to a tracker only while the queue
  // is empty, which keeps the admission order. In the DMA port's turn a
  // granted REQ request enters the queue and is allocated a cycle later.
  assign tracker_free = tracker_free_reg;
  assign queue_pop = queue_head_valid && tracker_free;
  assign direct = (dma_turn_reg ? dma_take : admit) && !queue_head_valid && tracker_free;
  assign queue_push = admit_any && !direct;
  assign alloc_fire = queue_pop || direct;

  // Request to place
  assign core_request = {trk_req_atomic_op, trk_req_class, trk_req_src, trk_req_tag, trk_req_addr};
  assign new_request = dma_go ? dma_request_reg : core_request;

  bhn_req_queue #(
      .ENTRIES(RQ_ENTRIES),
      .WIDTH  (Q_W)
  ) u_req_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(queue_push),
      .push_data(new_request),
      .pop(queue_pop),
      .head_valid(queue_head_valid),
      .head_data(queue_head),
      .count(queue_count),
      .full(queue_full)
  );

  // Allocation source select
  // The queue head, the DMA copy and the REQ fields are selected in one level
  // by registers, so each field passes one gate on its way to the hazard
  // search. The queue select copies the head-valid flag, which has too many
  // loads to drive it.
  assign queue_select_next = queue_push || (queue_head_valid && !queue_pop) ||
      (queue_count > QUEUE_ONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_select_reg <= 1'b0;
      dma_select_reg   <= 1'b0;
      core_select_reg  <= 1'b1;
    end else begin
      queue_select_reg <= queue_select_next;
      dma_select_reg   <= !queue_select_next && dma_req_valid && !dma_take;
      core_select_reg  <= !queue_select_next && !(dma_req_valid && !dma_take);
    end
  end

  assign alloc_entry = ({Q_W{queue_select_reg}} & queue_head) |
      ({Q_W{dma_select_reg}} & dma_request_reg) | ({Q_W{core_select_reg}} & core_request);
  assign alloc_class = alloc_entry[Q_CLASS+:`BHN_RC_W];
  assign alloc_src = alloc_entry[Q_SRC+:CORE_W];
  assign alloc_tag = alloc_entry[Q_TAG+:`BHN_TAG_W];
  assign alloc_addr = alloc_entry[Q_ADDR+:`BHN_ADDR_W];
  assign alloc_aop = alloc_entry[Q_ATOMIC+:3];

  // The hazard search compares each source's line and selects the result,
  // so the select registers do not lead its compare.
  assign alloc_lines = {
    core_request[Q_ADDR+6+:`BHN_LINE_W],
    dma_request_reg[Q_ADDR+6+:`BHN_LINE_W],
    queue_head[Q_ADDR+6+:`BHN_LINE_W]
  };
  assign alloc_selects = {core_select_reg, dma_select_reg, queue_select_reg};

  // Lowest free entry
  // The pick is formed a cycle ahead. The first and second free entries are
  // found from the entry states and this cycle's allocation chooses one,
  // which is registered with the entries below it. The entry retiring in
  // this cycle is registered as it is and takes the pick's place next cycle
  // if it lies below, so neither the allocation decision nor the retire
  // arbiter waits for a search over every entry. One log-depth prefix counts
  // the free entries at or below each position up to two, which gives both
  // searches without a chain across every entry.
  reg     [TRACKERS-1:0] pick_base_reg;
  reg     [TRACKERS-1:0] pick_below_reg;
  reg     [TRACKERS-1:0] ret_last_reg;
  reg                    two_free_reg;
  reg     [TRACKERS-1:0] one_cover;
  reg     [TRACKERS-1:0] two_cover;
  wire    [TRACKERS-1:0] free_now = ~ent_valid;
  integer                step;

  always @(*) begin
    one_cover = free_now;
    two_cover = {TRACKERS{1'b0}};
    for (step = 0; step < PREFIX_STEPS; step = step + 1) begin
      two_cover = two_cover | (two_cover << (1 << step)) | (one_cover & (one_cover << (1 << step)));
      one_cover = one_cover | (one_cover << (1 << step));
    end
  end

  wire [TRACKERS-1:0] first_free = free_now & ~(one_cover << 1);
  wire [TRACKERS-1:0] second_free = free_now & (one_cover << 1) & ~(two_cover << 1);
  wire                has_one = one_cover[TRACKERS-1];
  wire                has_two = two_cover[TRACKERS-1];
  wire                has_three = |(free_now & (two_cover << 1));

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_base_reg  <= {{(TRACKERS - 1) {1'b0}}, 1'b1};
      pick_below_reg <= {TRACKERS{1'b0}};
      ret_last_reg   <= {TRACKERS{1'b0}};
      two_free_reg   <= (TRACKERS > 1);
    end else begin
      pick_base_reg <= alloc_fire ? second_free : first_free;
      pick_below_reg <= alloc_fire ? ~two_cover : ~one_cover;
      ret_last_reg <= ret_vec;
      two_free_reg   <= ret_fire ? (alloc_fire ? has_two : has_one) :
          (alloc_fire ? has_three : has_two);
    end
  end

  always @(*) begin
    free_pick = (|(ret_last_reg & pick_below_reg)) ? ret_last_reg : pick_base_reg;
    alloc_vec = free_pick & {TRACKERS{alloc_fire}};
  end

  // Free tracker flag
  // The flag is registered from this cycle's retirement and allocation, so
  // the allocation decision does not wait for a search of every entry.
  always @(posedge clk) begin
    if (!rst_n) begin
      tracker_free_reg <= 1'b1;
    end else begin
      tracker_free_reg <= ret_fire || (tracker_free_reg && !(alloc_fire && !two_free_reg));
    end
  end

  // Credit returns
  // A credit return from the core that also spends a grant this cycle needs
  // a second reservation.
  assign crt_ready = !crt_err_busy;
  assign crt_take = crt_valid && crt_ready;
  assign crt_use = crt_take && ((use_reservation && (crt_src == trk_req_src)) ?
      res_many_reg[crt_src] : res_held_reg[crt_src]);
  assign crt_error = crt_take && !crt_use;

  // ==========================================================================
  // Free and reserved place counts
  // ==========================================================================
  // A request moving from the queue head into a tracker keeps its place, so
  // only admission takes a place and only a tracker's retirement returns one.
  // The increments are decided late in the cycle, so every stepped count is
  // formed from the register alone and the decision only selects one.
  function automatic [1:0] step_option;
    input up;
    input down_first;
    input down_second;
    begin
      case ({
        up, down_first, down_second
      })
        3'b100:                 step_option = 2'd0;
        3'b010, 3'b001, 3'b111: step_option = 2'd1;
        3'b011:                 step_option = 2'd2;
        default:                step_option = 2'd3;
      endcase
    end
  endfunction

  function automatic [RES_W-1:0] count_option;
    input [RES_W-1:0] count;
    input [1:0] option;
    begin
      case (option)
        2'd0:    count_option = count + RES_ONE;
        2'd1:    count_option = count - RES_ONE;
        2'd2:    count_option = count - RES_TWO;
        default: count_option = count;
      endcase
    end
  endfunction

  always @(*) begin
    for (c = 0; c < NUM_CORES; c = c + 1) begin
      // Each core reads its own flags, so neither the source's reservation
      // nor the credit return's needs a selection over every core.
      res_up[c] = gq_take && (gq_queue_place == c[CORE_W-1:0]);
      res_use[c] = accept && trk_req_granted && trk_req_src_hot[c] && res_held_reg[c];
      res_return[c]    = crt_take && (crt_src == c[CORE_W-1:0]) &&
          (res_use[c] ? res_many_reg[c] : res_held_reg[c]);
      res_step[2*c+:2] = step_option(res_up[c], res_use[c], res_return[c]);
    end

    case ({
      ret_fire, admit_any
    })
      2'b10:   place_step = 2'd0;
      2'b01:   place_step = 2'd1;
      default: place_step = 2'd3;
    endcase

    total_step = step_option(grant_fire, use_reservation || dma_use, crt_use);
  end

  // Flags one cycle ahead
  // The unreserved-free flag and the per-core reservation flags sit on the
  // grant and admission paths. Each is formed for every step from the
  // registers, and the step only selects one, so no compare follows it.
  always @(*) begin
    for (p = 0; p < 4; p = p + 1) begin
      for (t = 0; t < 4; t = t + 1) begin
        free_after[4*p+t] = (count_option(place_free_reg, p[1:0]) >
                             count_option(res_total_reg, t[1:0]));
      end
    end

    for (c = 0; c < NUM_CORES; c = c + 1) begin
      for (t = 0; t < 4; t = t + 1) begin
        core_option  = count_option(res_count_reg[c], t[1:0]);
        core_held[t] = (core_option != {RES_W{1'b0}});
        core_many[t] = (core_option > RES_ONE);
      end
      res_held_next[c] = core_held[res_step[2*c+:2]];
      res_many_next[c] = core_many[res_step[2*c+:2]];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      unreserved_free_reg <= 1'b1;
    end else begin
      unreserved_free_reg <= free_after[{place_step, total_step}];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      res_held_reg <= {NUM_CORES{1'b0}};
      res_many_reg <= {NUM_CORES{1'b0}};
    end else begin
      res_held_reg <= res_held_next;
      res_many_reg <= res_many_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      place_free_reg <= PLACE_COUNT;
      res_total_reg  <= {RES_W{1'b0}};
      for (c = 0; c < NUM_CORES; c = c + 1) begin
        res_count_reg[c] <= {RES_W{1'b0}};
      end
    end else begin
      place_free_reg <= count_option(place_free_reg, place_step);
      res_total_reg  <= count_option(res_total_reg, total_step);
      for (c = 0; c < NUM_CORES; c = c + 1) begin
        res_count_reg[c] <= count_option(res_count_reg[c], res_step[2*c+:2]);
      end
    end
  end

  // ==========================================================================
  // Retry and error answers
  // ==========================================================================
  assign {rq_op, ans_status, ans_src, ans_tag, ans_addr} = rq_head;
  assign ans_op = rq_op;

  bhn_tracker_fifo #(
      .DEPTH(RETRY_DEPTH),
      .WIDTH(RQ_W)
  ) u_retry_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (answer),
      .push_data({answer_op, answer_status, trk_req_src, trk_req_tag, trk_req_addr}),
      .pop      (ans_pop),
      .head     (rq_head),
      .empty    (rq_empty),
      .full     (rq_full)
  );

  // ==========================================================================
  // Credit grants
  // ==========================================================================
  // A core joins the grant queue in the cycle after its RetryAck leaves, so
  // a CreditGrant never overtakes the RetryAck it answers. No grant is
  // decided while an answer waits, and grants leave ahead of answers, so RSP
  // carries both in grant-queue order.
  always @(posedge clk) begin
    if (!rst_n) begin
      owe_core_reg <= 1'b0;
    end else begin
      owe_core_reg <= retry_sent;
    end
  end

  always @(posedge clk) begin
    owe_place_reg <= ans_src;
  end

  // ==========================================================================
  // DMA position in the grant queue
  // ==========================================================================
  // The DMA port waits beside the core queue. It joins in the cycle after it
  // owes and counts the places queued ahead of it, less a head taken in that
  // cycle. Each later take passes one, and with none left the next grant is
  // the DMA port's reservation.
  assign dma_first = dma_queued_reg && !dma_join_reg && (dma_ahead_reg == {GQ_CNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_join_reg <= 1'b0;
    end else begin
      dma_join_reg <= dma_owe;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_ahead_reg <= {GQ_CNT_W{1'b0}};
    end else if (dma_join_reg) begin
      dma_ahead_reg <= gq_count - {{(GQ_CNT_W - 1) {1'b0}}, gq_take};
    end else if (gq_take && (dma_ahead_reg != {GQ_CNT_W{1'b0}})) begin
      dma_ahead_reg <= dma_ahead_reg - {{(GQ_CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // The DMA port's grant is only a reservation and sends no flit.
  assign gq_head_valid = gq_queue_valid || dma_first;
  assign gq_head_dma = dma_first;
  assign gq_head_count = dma_first ? {{(GRANT_COUNT_W - 1) {1'b0}}, 1'b1} : gq_queue_count;
  assign grant_ready = gq_head_valid && unreserved_free && !gf_full;
  assign grant_fire = grant_ready && rq_empty;
  assign gq_take = grant_fire && !dma_first;
  assign dma_grant = grant_fire && dma_first;

  // REQ is held in the cycle after a grant could be decided. A request
  // without a grant taken then would be retried and refill the answer queue,
  // and an unbroken run of them would keep the grant from ever being decided.
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_hold_reg <= 1'b0;
    end else begin
      grant_hold_reg <= grant_ready;
    end
  end

  // Retried cores not yet in the queue
  // New requests are retried until the core has joined, which keeps them
  // behind it.
  always @(posedge clk) begin
    if (!rst_n) begin
      retry_pending_reg <= {RQ_CNT_W{1'b0}};
    end else begin
      retry_pending_reg <= retry_pending_reg + {{(RQ_CNT_W - 1) {1'b0}}, retry} -
          {{(RQ_CNT_W - 1) {1'b0}}, owe_core_reg};
    end
  end

  bhn_grant_queue #(
      .PLACES (NUM_CORES),
      .COUNT_W(GRANT_COUNT_W)
  ) u_grant_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .owe_valid     (owe_core_reg),
      .owe_place     (owe_place_reg),
      .owe_place_next(ans_src),
      .take          (gq_take),
      .head_valid    (gq_queue_valid),
      .head_place    (gq_queue_place),
      .head_count    (gq_queue_count),
      .empty         (gq_empty),
      .count         (gq_count),
      .owe_saturated (gq_owe_saturated)
  );

  bhn_tracker_fifo #(
      .DEPTH(2),
      .WIDTH(CORE_W)
  ) u_grant_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (gq_take),
      .push_data(gq_queue_place),
      .pop      (grant_pop),
      .head     (grant_core),
      .empty    (gf_empty),
      .full     (gf_full)
  );

  // Retry count
  assign retry_sent = ans_pop && (rq_op == `BHN_RSP_RETRY_ACK);

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_retry_reg <= 1'b0;
    end else begin
      cnt_retry_reg <= retry_sent;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign ans_valid = !rq_empty;
  assign grant_valid = !gf_empty;
  assign cnt_retry = cnt_retry_reg;
  assign dma_queued = dma_queued_reg;
  assign dma_reserved = dma_res_reg;
  assign free_count = place_free_reg;
  assign res_total = res_total_reg;

endmodule
