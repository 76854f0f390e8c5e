// ============================================================================
// tb_sharer.sv : sharer decode and encode against a field model
// ============================================================================
`include "bhn_defs.vh"

module tb_sharer #(
    parameter NUM_CORES  = 64,
    parameter SHARER_FMT = 0,
    parameter TAG_W      = 28,
    parameter ITERATIONS = 100000
);

  localparam CORE_W = $clog2(NUM_CORES);
  localparam CNT_W = $clog2(NUM_CORES + 1);
  localparam ENTRY_W = (SHARER_FMT == 0) ? 35 + TAG_W : 4 + TAG_W + NUM_CORES + 2 * (CORE_W + 3);
  localparam SLOT_W = (ENTRY_W > 64) ? ENTRY_W : 64;
  localparam GROUP_SIZE = (NUM_CORES > 16) ? NUM_CORES / 16 : 1;
  localparam GROUPS = NUM_CORES / GROUP_SIZE;
  localparam SP_W = CORE_W + 3;

  `include "bhn_dir_entry.vh"

  // ==========================================================================
  // Field view of an entry, both formats
  // ==========================================================================
  typedef struct {
    bit [1:0]           dir_state;
    bit [TAG_W-1:0]     tag;
    bit                 coarse;
    bit [15:0]          groups;
    int                 core[3];
    bit [2:0]           valid;
    bit [2:0]           spec_rd;
    bit [1:0]           epoch[3];
    bit [NUM_CORES-1:0] vector;
    bit                 spec_wr;
    bit                 overflow;
  } fields_t;

  function automatic fields_t empty();
    fields_t f;
    f.dir_state = 0;
    f.tag       = 0;
    f.coarse    = 0;
    f.groups    = 0;
    f.valid     = 0;
    f.spec_rd   = 0;
    f.vector    = 0;
    f.spec_wr   = 0;
    f.overflow  = 0;
    for (int k = 0; k < 3; k++) begin
      f.core[k]  = 0;
      f.epoch[k] = 0;
    end
    return f;
  endfunction

  // Slot image of either format
  function automatic bit [SLOT_W-1:0] pack(fields_t f);
    bit [SLOT_W-1:0] s;
    s           = '0;
    s[1:0]      = f.dir_state;
    s[2+:TAG_W] = f.tag;
    if (SHARER_FMT == 0) begin
      s[2+TAG_W] = f.coarse;
      if (f.coarse) s[3+TAG_W+:16] = f.groups;
      for (int k = 0; k < 3; k++) begin
        if (!f.coarse) s[3+TAG_W+6*k+:6] = 6'(f.core[k]);
        s[21+TAG_W+k]      = f.valid[k];
        s[24+TAG_W+k]      = f.spec_rd[k];
        s[27+TAG_W+2*k+:2] = f.epoch[k];
      end
      s[33+TAG_W] = f.spec_wr;
      s[34+TAG_W] = f.overflow;
    end else begin
      s[2+TAG_W+:NUM_CORES] = f.vector;
      for (int k = 0; k < 2; k++) begin
        s[2+TAG_W+NUM_CORES+k*SP_W+:CORE_W]     = CORE_W'(f.core[k]);
        s[2+TAG_W+NUM_CORES+k*SP_W+CORE_W]      = f.valid[k];
        s[2+TAG_W+NUM_CORES+k*SP_W+CORE_W+1+:2] = f.epoch[k];
      end
      s[2+TAG_W+NUM_CORES+2*SP_W] = f.spec_wr;
      s[3+TAG_W+NUM_CORES+2*SP_W] = f.overflow;
    end
    return s;
  endfunction

  function automatic bit [NUM_CORES-1:0] holders(fields_t f);
    bit [NUM_CORES-1:0] h = '0;
    if (f.dir_state == 0) return h;
    if (SHARER_FMT != 0) return f.vector;
    if (f.coarse) begin
      for (int c = 0; c < NUM_CORES; c++) h[c] = f.groups[c/GROUP_SIZE];
    end else begin
      for (int k = 0; k < 3; k++) if (f.valid[k]) h[f.core[k]] = 1'b1;
    end
    return h;
  endfunction

  // ==========================================================================
  // Random well-formed entries with speculation
  // ==========================================================================
  function automatic int distinct_core(bit [NUM_CORES-1:0] used);
    int c;
    do c = $urandom_range(NUM_CORES - 1, 0); while (used[c]);
    return c;
  endfunction

  function automatic fields_t random_entry();
    fields_t                 f = empty();
    int                      r = $urandom_range(9, 0);
    bit      [NUM_CORES-1:0] used = '0;
    if (r == 0) return f;
    f.tag = TAG_W'({$urandom(), $urandom()});
    if (SHARER_FMT == 0) begin
      if (r < 4) begin
        f.dir_state = DS_E;
        f.core[0]   = $urandom_range(NUM_CORES - 1, 0);
        f.valid     = 3'b001;
        f.spec_rd   = 3'($urandom_range(1, 0));
        f.epoch[0]  = 2'($urandom());
        f.spec_wr   = $urandom_range(1, 0);
      end else if (r < 6) begin
        f.dir_state = DS_S;
        f.coarse    = 1;
        f.groups    = 16'($urandom()) & 16'((32'd1 << GROUPS) - 1);
        if (f.groups == 0) f.groups[0] = 1'b1;
        f.overflow = $urandom_range(1, 0);
      end else begin
        f.dir_state    = DS_S;
        f.valid = 3'($urandom_range(7, 1));
        for (int k = 0; k < 3; k++) begin
          if (f.valid[k]) begin
            f.core[k]       = distinct_core(used);
            used[f.core[k]] = 1'b1;
            f.spec_rd[k]    = $urandom_range(1, 0);
            f.epoch[k]      = 2'($urandom());
          end
        end
        f.overflow = $urandom_range(1, 0);
      end
    end else begin
      if (r < 4) begin
        f.dir_state                              = DS_E;
        f.vector[$urandom_range(NUM_CORES-1, 0)] = 1'b1;
        f.spec_wr                                = $urandom_range(1, 0);
      end else begin
        f.dir_state = DS_S;
        f.vector    = NUM_CORES'({$urandom(), $urandom()});
        if (f.vector == 0) f.vector[0] = 1'b1;
        f.overflow = $urandom_range(1, 0);
      end
      for (int k = 0; k < 2; k++) begin
        if ($urandom_range(1, 0) && ($countones(f.vector) > $countones(used))) begin
          int c;
          do c = $urandom_range(NUM_CORES - 1, 0); while (!f.vector[c] || used[c]);
          used[c]    = 1'b1;
          f.core[k]  = c;
          f.valid[k] = 1'b1;
          f.epoch[k] = 2'($urandom());
        end
      end
      // A speculative writer holds pointer 0
      if (f.spec_wr) begin
        int owner = 0;
        for (int c = 0; c < NUM_CORES; c++) if (f.vector[c]) owner = c;
        f.core[0]  = owner;
        f.valid[0] = 1'b1;
        if (f.valid[1] && f.core[1] == owner) f.valid[1] = 0;
      end
      for (int k = 0; k < 2; k++)
      if (!f.valid[k]) begin
        f.core[k]  = 0;
        f.epoch[k] = 0;
      end
    end
    return f;
  endfunction

  // ==========================================================================
  // Model of the update rules
  // ==========================================================================
  bit [NUM_CORES*4-1:0] live_map;

  function automatic bit live(int core, bit [1:0] epoch);
    return live_map[core*4+epoch];
  endfunction

  function automatic fields_t expected(fields_t f, int op, int core, bit [TAG_W-1:0] tag_in,
                                       bit set_reader, bit set_writer, bit [1:0] epoch_in);
    fields_t c = f;
    fields_t n = empty();
    int      match_slot = -1;
    int      free_slot = -1;

    // Stale bits first
    for (int k = 0; k < 3; k++) begin
      bit stale = (SHARER_FMT == 0) ? (c.valid[k] && c.spec_rd[k] && !c.coarse && !live(
          c.core[k], c.epoch[k]
      )) : (k < 2 && c.valid[k] && !live(
          c.core[k], c.epoch[k]
      ));
      if (stale) begin
        if (SHARER_FMT == 0) begin
          c.spec_rd[k] = 0;
          c.epoch[k]   = 0;
        end else begin
          c.valid[k] = 0;
          c.core[k]  = 0;
          c.epoch[k] = 0;
        end
      end
    end
    if (f.spec_wr && !(f.valid[0] && !f.coarse && live(f.core[0], f.epoch[0]))) c.spec_wr = 0;
    for (int k = 2; k >= 0; k--) begin
      if (k < ((SHARER_FMT == 0) ? 3 : 2)) begin
        if (c.valid[k] && !c.coarse && c.core[k] == core) match_slot = k;
        if (!c.valid[k]) free_slot = k;
      end
    end

    case (op)
      ENC_OWNER: begin
        n.dir_state = DS_E;
        n.tag = tag_in;
        if (SHARER_FMT == 0) begin
          n.core[0] = core;
          n.valid   = 3'b001;
          if (match_slot >= 0 && c.spec_rd[match_slot]) begin
            n.spec_rd[0] = 1;
            n.epoch[0]   = c.epoch[match_slot];
          end
          if (set_reader) n.spec_rd[0] = 1;
          if (set_reader || set_writer) n.epoch[0] = epoch_in;
        end else begin
          n.vector[core] = 1'b1;
          if (match_slot >= 0) begin
            n.core[0]  = core;
            n.valid[0] = 1;
            n.epoch[0] = c.epoch[match_slot];
          end
          if (set_reader || set_writer) begin
            n.core[0]  = core;
            n.valid[0] = 1;
            n.epoch[0] = epoch_in;
          end
        end
        // A kept writer keeps its epoch.
        if (SHARER_FMT == 0 && c.dir_state == DS_E && match_slot == 0 && c.spec_wr && !c.spec_rd[0]
            && !set_reader && !set_writer)
          n.epoch[0] = c.epoch[0];
        n.spec_wr = ((c.dir_state == DS_E) && match_slot == 0 && c.spec_wr) || set_writer;
      end
      ENC_ADD: begin
        n    = c;
        n.dir_state = DS_S;
        if (SHARER_FMT == 0) begin
          if (c.coarse) begin
            n.groups[core/GROUP_SIZE] = 1'b1;
            n.overflow                = c.overflow || set_reader;
          end else if (match_slot >= 0) begin
            if (set_reader) begin
              n.spec_rd[match_slot] = 1;
              n.epoch[match_slot]   = epoch_in;
            end
          end else if (free_slot >= 0) begin
            n.core[free_slot]    = core;
            n.valid[free_slot]   = 1;
            n.spec_rd[free_slot] = set_reader;
            n.epoch[free_slot]   = set_reader ? epoch_in : 2'b00;
          end else begin
            n           = empty();
            n.dir_state = DS_S;
            n.tag       = c.tag;
            n.coarse    = 1;
            for (int k = 0; k < 3; k++) n.groups[c.core[k]/GROUP_SIZE] = 1'b1;
            n.groups[core/GROUP_SIZE] = 1'b1;
            n.overflow                = c.overflow || (c.spec_rd != 0) || c.spec_wr || set_reader;
          end
        end else begin
          n.vector[core] = 1'b1;
          if (set_reader) begin
            if (match_slot >= 0) begin
              for (int k = 0; k < 2; k++)
              if (c.valid[k] && c.core[k] == core) n.epoch[k] = epoch_in;
            end else if (free_slot >= 0) begin
              n.core[free_slot]  = core;
              n.valid[free_slot] = 1;
              n.epoch[free_slot] = epoch_in;
            end else begin
              n.overflow = 1;
            end
          end
        end
      end
      ENC_REMOVE: begin
        n = c;
        if (SHARER_FMT == 0 && c.coarse) begin
          n.spec_wr = 0;
        end else begin
          for (int k = 0; k < 3; k++) begin
            if (c.valid[k] && c.core[k] == core) begin
              n.valid[k]   = 0;
              n.core[k]    = 0;
              n.spec_rd[k] = 0;
              n.epoch[k]   = 0;
            end
          end
          if (match_slot == 0) n.spec_wr = 0;
          if (SHARER_FMT != 0) n.vector[core] = 1'b0;
          if ((SHARER_FMT == 0) ? (n.valid == 0) : (n.vector == 0)) n = empty();
        end
      end
      ENC_CLEAR: n = empty();
      ENC_MARK: begin
        n = c;
        if (c.dir_state == DS_I) n = empty();
        else if (set_reader) begin
          if (SHARER_FMT == 0 && c.coarse) begin
            n.overflow = 1;
          end else if (match_slot >= 0) begin
            if (SHARER_FMT == 0) n.spec_rd[match_slot] = 1;
            n.epoch[match_slot] = epoch_in;
          end else if (SHARER_FMT != 0 && free_slot >= 0) begin
            n.core[free_slot]  = core;
            n.valid[free_slot] = 1;
            n.epoch[free_slot] = epoch_in;
          end else if (SHARER_FMT != 0) begin
            n.overflow = 1;
          end
        end
      end
      default: begin
        n = c;
        if (c.dir_state == DS_I) n = empty();
      end
    endcase
    return n;
  endfunction

  // ==========================================================================
  // Units under test
  // ==========================================================================
  reg  [     SLOT_W-1:0] entry;
  reg  [            2:0] op;
  reg  [     CORE_W-1:0] core;
  reg  [      TAG_W-1:0] tag_in;
  reg                    set_reader;
  reg                    set_writer;
  reg  [            1:0] epoch_in;
  wire [            1:0] state;
  wire [      TAG_W-1:0] tag;
  wire [  NUM_CORES-1:0] decoded_holders;
  wire [     CORE_W-1:0] owner;
  wire [      CNT_W-1:0] count;
  wire                   has_spec;
  wire                   live_spec;
  wire [            2:0] stale_ptr;
  wire                   stale_wr;
  wire [     SLOT_W-1:0] entry_out;
  wire                   out_has_spec;
  wire                   overflow_new;
  wire [            2:0] spec_live;
  wire                   wr_live;
  wire                   wr_dead;
  wire                   own_exact;
  wire                   own_live;
  bit  [NUM_CORES*4-1:0] dead_map;

  bhn_sharer_dec #(
      .NUM_CORES (NUM_CORES),
      .SHARER_FMT(SHARER_FMT),
      .TAG_W     (TAG_W),
      .SLOT_W    (SLOT_W)
  ) u_dec (
      .entry    (entry),
      .live_map (live_map),
      .dead_map (dead_map),
      .req_core (core),
      .req_live (live_map[core*4+:4]),
      .state    (state),
      .tag      (tag),
      .holders  (decoded_holders),
      .owner    (owner),
      .count    (count),
      .has_spec (has_spec),
      .live_spec(live_spec),
      .stale_ptr(stale_ptr),
      .stale_wr (stale_wr),
      .spec_live(spec_live),
      .wr_live  (wr_live),
      .wr_dead  (wr_dead),
      .own_exact(own_exact),
      .own_live (own_live)
  );

  bhn_sharer_enc #(
      .NUM_CORES (NUM_CORES),
      .SHARER_FMT(SHARER_FMT),
      .TAG_W     (TAG_W),
      .SLOT_W    (SLOT_W)
  ) u_enc (
      .entry_in    (entry),
      .op          (op),
      .core        (core),
      .tag_in      (tag_in),
      .stale_ptr   (stale_ptr),
      .stale_wr    (stale_wr),
      .spec_rd_set (set_reader),
      .spec_wr_set (set_writer),
      .spec_epoch  (epoch_in),
      .entry_out   (entry_out),
      .has_spec    (out_has_spec),
      .overflow_new(overflow_new)
  );

  // ==========================================================================
  // Test
  // ==========================================================================
  int errors;
  int row_hits[string];

  task automatic fail_check(string what);
    errors++;
    if (errors < 20) $error("%s", what);
  endtask

  initial begin
    errors = 0;
    for (int i = 0; i < ITERATIONS; i++) begin
      automatic fields_t                 f = random_entry();
      automatic fields_t                 x;
      automatic bit      [NUM_CORES-1:0] h = holders(f);
      automatic bit      [NUM_CORES-1:0] active = '0;
      automatic int                      operation_roll = $urandom_range(9, 0);
      automatic int                      c;
      automatic bit expected_live = 0, expected_has = 0;
      automatic bit [2:0] expected_stale = 0;
      automatic bit       expected_stale_writer;

      // Live map, dense or sparse, covering some of the entry's own pointers.
      for (int b = 0; b < NUM_CORES * 4; b++) live_map[b] = ($urandom_range(3, 0) == 0);
      for (int k = 0; k < 3; k++) if ($urandom_range(1, 0)) live_map[f.core[k]*4+f.epoch[k]] = 1'b1;
      for (int a = 0; a < NUM_CORES; a++) active[a] = |live_map[a*4+:4];
      for (int b = 0; b < NUM_CORES * 4; b++)
      dead_map[b] = !live_map[b] && ($urandom_range(1, 0) == 0);

      // Requester named half the time
      c = $urandom_range(NUM_CORES - 1, 0);
      if (h != 0 && $urandom_range(1, 0)) begin
        do c = $urandom_range(NUM_CORES - 1, 0); while (!h[c]);
      end

      // Pipeline-like operation
      if (operation_roll < 3) op = ENC_OWNER;
      else if (operation_roll < 6 && f.dir_state != DS_I && !(f.dir_state == DS_E && h[c]))
        op = ENC_ADD;
      else if (operation_roll < 8 && h[c]) op = ENC_REMOVE;
      else if (operation_roll == 8) op = ENC_CLEAR;
      else if (operation_roll == 9 && h[c] && $urandom_range(1, 0)) op = ENC_MARK;
      else op = ENC_KEEP;
      core = CORE_W'(c);
      tag_in = TAG_W'({$urandom(), $urandom()});
      set_reader = (op == ENC_OWNER || op == ENC_ADD) && ($urandom_range(3, 0) == 0) ||
          (op == ENC_MARK && $urandom_range(3, 0) != 0);
      set_writer = (op == ENC_OWNER) && ($urandom_range(3, 0) == 0);
      epoch_in = 2'($urandom());
      entry = pack(f);
      #1;

      // Decode
      for (int k = 0; k < 3; k++) begin
        if (SHARER_FMT == 0) begin
          if (f.valid[k] && f.spec_rd[k]) begin
            expected_has = 1;
            if (live(f.core[k], f.epoch[k])) expected_live = 1;
            else expected_stale[k] = 1;
          end
        end else if (k < 2 && f.valid[k]) begin
          expected_has = 1;
          if (live(f.core[k], f.epoch[k])) expected_live = 1;
          else expected_stale[k] = 1;
        end
      end
      expected_stale_writer = f.spec_wr && !(f.valid[0] && live(f.core[0], f.epoch[0]));
      if (f.spec_wr) expected_has = 1;
      if (f.spec_wr && !expected_stale_writer) expected_live = 1;
      if (f.overflow && ((h & active) != 0)) expected_live = 1;

      if (state !== f.dir_state || (f.dir_state != 0 && tag !== f.tag))
        fail_check("decoded state or tag");
      if (decoded_holders !== h)
        fail_check($sformatf("holders %h expected %h", decoded_holders, h));
      // Holder counts saturate at four, and a coarse entry counts as four.
      begin
        automatic int sat = (NUM_CORES < 4) ? NUM_CORES : 4;
        automatic
        int
        expected_count = (f.dir_state == 0) ? 0 : (f.coarse && SHARER_FMT == 0) ? sat : ($countones(
            h
        ) > sat) ? sat : $countones(
            h
        );
        if (count !== CNT_W'(expected_count))
          fail_check($sformatf("count %0d expected %0d", count, expected_count));
      end
      if (f.dir_state == DS_E && h[owner] !== 1'b1) fail_check("owner");
      if (has_spec !== expected_has)
        fail_check($sformatf("has_spec %b expected %b", has_spec, expected_has));
      if (live_spec !== expected_live)
        fail_check($sformatf("live_spec %b expected %b", live_spec, expected_live));
      if (stale_ptr !== expected_stale)
        fail_check($sformatf("stale_ptr %b expected %b", stale_ptr, expected_stale));
      if (stale_wr !== expected_stale_writer)
        fail_check($sformatf("stale_wr %b expected %b", stale_wr, expected_stale_writer));

      // Per-pointer liveness and own bits
      begin
        automatic bit [2:0] expected_spec_live = 0;
        automatic
        bit
            expected_writer_live, expected_writer_dead, expected_own_exact = 0, expected_own_live;
        for (int k = 0; k < ((SHARER_FMT == 0) ? 3 : 2); k++) begin
          if (f.dir_state != 0 && f.valid[k] && (SHARER_FMT != 0 || (f.spec_rd[k] && !f.coarse)) && live(
                  f.core[k], f.epoch[k]
              ))
            expected_spec_live[k] = 1;
          if (expected_spec_live[k] && f.core[k] == c) expected_own_exact = 1;
        end
        expected_writer_live = f.dir_state != 0 && f.spec_wr && !expected_stale_writer;
        expected_writer_dead = expected_stale_writer && f.valid[0] && dead_map[f.core[0]*4+f.epoch[0]];
        if (expected_writer_live && f.core[0] == c) expected_own_exact = 1;
        expected_own_live = expected_own_exact || (f.overflow && h[c] && active[c]);
        if (spec_live !== expected_spec_live)
          fail_check($sformatf("spec_live %b expected %b", spec_live, expected_spec_live));
        if (wr_live !== expected_writer_live) fail_check("wr_live");
        if (wr_dead !== expected_writer_dead) fail_check("wr_dead");
        if (own_exact !== expected_own_exact) fail_check("own_exact");
        if (own_live !== expected_own_live) fail_check("own_live");
        if (expected_writer_dead) row_hits["dead_writer"]++;
        if (expected_own_live && !expected_own_exact) row_hits["own_through_overflow"]++;
      end

      // Encode
      x = expected(f, op, c, tag_in, set_reader, set_writer, epoch_in);
      if (entry_out !== pack(x)) begin
        fail_check($sformatf(
                   "op %0d core %0d rd %b wr %b: entry %h from %h, expected %h",
                   op,
                   c,
                   set_reader,
                   set_writer,
                   entry_out,
                   entry,
                   pack(
                       x
                   )
                   ));
      end
      if (out_has_spec !== ((x.spec_rd & x.valid) != 0 || (SHARER_FMT != 0 && x.valid[1:0] != 0) || x.spec_wr)) begin
        fail_check("encoded speculation flag");
      end
      if (overflow_new !== (x.overflow && !f.overflow)) fail_check("overflow_new");
      if (op == ENC_MARK && set_reader) row_hits["mark"]++;
      if (op == ENC_MARK && x.overflow && !f.overflow) row_hits["mark_overflow"]++;
      if (op == ENC_ADD && !f.coarse && x.coarse) row_hits["coarse_conversion"]++;
      if (op == ENC_ADD && x.overflow && !f.overflow) row_hits["overflow_set"]++;
      if (expected_stale != 0) row_hits["stale_pointer"]++;
      if (expected_stale_writer) row_hits["stale_writer"]++;
      if (expected_live) row_hits["live"]++;
    end

    // A poisoned slot decodes to no holder and passes the encoder unchanged
    for (int operation = 0; operation <= 5; operation++) begin
      for (int b = 0; b < NUM_CORES * 4; b++) live_map[b] = $urandom_range(1, 0);
      dead_map   = ~live_map;
      entry      = SLOT_W'(DS_POISON);
      op         = 3'(operation);
      core       = CORE_W'($urandom_range(NUM_CORES - 1, 0));
      tag_in     = TAG_W'({$urandom(), $urandom()});
      set_reader = $urandom_range(1, 0);
      set_writer = $urandom_range(1, 0);
      epoch_in   = 2'($urandom());
      #1;
      if (state !== DS_POISON || decoded_holders !== '0 || count !== '0)
        fail_check("poisoned slot decoded with a holder");
      if (has_spec || live_spec || stale_ptr !== 3'b000 || stale_wr || spec_live !== 3'b000)
        fail_check("poisoned slot decoded with speculation");
      if (wr_live || wr_dead || own_exact || own_live)
        fail_check("poisoned slot decoded with a writer or own bits");
      if (entry_out !== entry || out_has_spec || overflow_new)
        fail_check($sformatf("op %0d changed a poisoned slot to %h", operation, entry_out));
    end

    foreach (row_hits[k]) $display("coverage %s %0d", k, row_hits[k]);
    begin
      automatic
      string
      need[$] = '{
          "overflow_set",
          "stale_pointer",
          "stale_writer",
          "live",
          "dead_writer",
          "own_through_overflow",
          "mark",
          "mark_overflow"
      };
      if (SHARER_FMT == 0) need.push_back("coarse_conversion");
      foreach (need[i])
      if (!row_hits.exists(need[i])) fail_check($sformatf("case never reached: %s", need[i]));
    end
    if (errors == 0)
      $display(
          "PASS tb_sharer cores %0d format %0d iterations %0d", NUM_CORES, SHARER_FMT, ITERATIONS
      );
    else $error("FAIL tb_sharer with %0d errors", errors);
    $finish;
  end

endmodule
