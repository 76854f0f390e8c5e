// ============================================================================
// tb_conflict_arb.sv : DMA conflict sets of the conflict arbiter
// ============================================================================
`include "bhn_defs.vh"

module tb_conflict_arb;

  localparam NUM_CORES = 16;
  localparam CORE_W = $clog2(NUM_CORES);
  localparam TS_W = `BHN_TS_W;

  reg                       clk;
  reg  [        CORE_W-1:0] d0_src;
  reg  [        CORE_W-1:0] d1_src;
  reg  [NUM_CORES*TS_W-1:0] start_ts;
  reg                       enable;
  reg                       access_read;
  reg                       access_write;
  reg                       dma;
  reg                       transactional;
  reg                       older_wins;
  reg  [        CORE_W-1:0] src;
  reg  [     NUM_CORES-1:0] readers;
  reg  [     NUM_CORES-1:0] writer;
  reg  [     NUM_CORES-1:0] ovf_active;
  reg  [     NUM_CORES-1:0] e_owner;
  wire                      requester_loses;
  wire                      requester_false;
  wire [     NUM_CORES-1:0] holder_aborts;
  wire [     NUM_CORES-1:0] holder_false;
  wire [  `BHN_CAUSE_W-1:0] holder_cause;

  bhn_conflict_arb #(
      .NUM_CORES(NUM_CORES)
  ) dut (
      .clk            (clk),
      .d0_src         (d0_src),
      .d1_src         (d1_src),
      .start_ts       (start_ts),
      .enable         (enable),
      .access_read    (access_read),
      .access_write   (access_write),
      .dma            (dma),
      .transactional  (transactional),
      .older_wins     (older_wins),
      .src            (src),
      .readers        (readers),
      .writer         (writer),
      .ovf_active     (ovf_active),
      .e_owner        (e_owner),
      .requester_loses(requester_loses),
      .requester_false(requester_false),
      .holder_aborts  (holder_aborts),
      .holder_false   (holder_false),
      .holder_cause   (holder_cause)
  );

  always #5 clk = !clk;

  // ==========================================================================
  // One DMA lookup
  // ==========================================================================
  // The DMA port carries src 0, which must not exclude core 0 from the
  // holders, so dma_src is varied as well.
  int errors;
  int dma_src = 0;

  task automatic lookup(
      input string name, input bit write, input bit line_exclusive, input int owner,
      input bit [NUM_CORES-1:0] spec_readers, input bit [NUM_CORES-1:0] spec_writer,
      input bit [NUM_CORES-1:0] overflow_active, input bit [NUM_CORES-1:0] want_aborts,
      input bit [NUM_CORES-1:0] want_false);
    @(negedge clk);
    enable        = 1'b1;
    access_read   = !write;
    access_write  = write;
    dma           = 1'b1;
    transactional = 1'b0;
    src           = CORE_W'(dma_src);
    readers       = spec_readers;
    writer        = spec_writer;
    ovf_active    = overflow_active;
    e_owner       = line_exclusive ? (NUM_CORES'(1) << owner) : '0;
    #1;
    if (requester_loses || holder_aborts !== want_aborts || holder_false !== want_false ||
        (want_aborts != '0 && holder_cause !== `BHN_CAUSE_DMA)) begin
      errors++;
      $display("ERROR %s: loses %b aborts %h false %h cause %h, expected aborts %h false %h", name,
               requester_loses, holder_aborts, holder_false, holder_cause, want_aborts, want_false);
    end
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  initial begin
    clk          = 1'b0;
    d0_src       = '0;
    d1_src       = '0;
    start_ts     = '0;
    enable       = 1'b0;
    access_read  = 1'b0;
    access_write = 1'b0;
    dma          = 1'b0;
    older_wins   = 1'b1;
    errors       = 0;
    repeat (3) @(posedge clk);

    // DMA read
    lookup("read E owner without speculation", 0, 1, 3, '0, '0, '0, '0, '0);
    lookup("read E owner as exact reader", 0, 1, 3, 16'h0008, '0, '0, 16'h0008, '0);
    lookup("read E owner as overflow reader", 0, 1, 5, '0, '0, 16'h0020, 16'h0020, 16'h0020);
    lookup("read S under overflow", 0, 0, 0, '0, '0, 16'h0006, '0, '0);
    lookup("read S with exact readers", 0, 0, 0, 16'h0006, '0, '0, '0, '0);
    lookup("read with live writer", 0, 1, 7, '0, 16'h0080, '0, 16'h0080, '0);

    // DMA write
    lookup("write S under overflow", 1, 0, 0, '0, '0, 16'h0006, 16'h0006, 16'h0006);
    lookup("write with exact readers", 1, 0, 0, 16'h0030, '0, 16'h0100, 16'h0130, 16'h0100);
    lookup("write E owner without speculation", 1, 1, 9, '0, '0, '0, '0, '0);

    // Core 0 and the core named by src are holders like any other
    lookup("write, core 0 a live reader", 1, 0, 0, 16'h0001, '0, '0, 16'h0001, '0);
    lookup("read, core 0 the live writer", 0, 1, 0, '0, 16'h0001, '0, 16'h0001, '0);
    lookup("read, core 0 the E owner and reader", 0, 1, 0, 16'h0001, '0, '0, 16'h0001, '0);
    dma_src = 6;
    lookup("write, src core a live reader", 1, 0, 0, 16'h0040, '0, 16'h0002, 16'h0042, 16'h0002);
    lookup("read, src core the E owner under overflow", 0, 1, 6, '0, '0, 16'h0040, 16'h0040,
           16'h0040);

    // Random vectors against the conflict rules
    for (int i = 0; i < 2000; i++) begin
      automatic bit [NUM_CORES-1:0] readers_live = NUM_CORES'($urandom) & NUM_CORES'($urandom);
      automatic bit [NUM_CORES-1:0] writer_live = '0;
      automatic bit [NUM_CORES-1:0] overflow_set = NUM_CORES'($urandom) & NUM_CORES'($urandom);
      automatic bit [NUM_CORES-1:0] owner_set, exact_set, all_set;
      automatic bit is_write = 1'($urandom);
      automatic bit exclusive = 1'($urandom);
      automatic int owner = $urandom_range(NUM_CORES - 1);
      dma_src = $urandom_range(NUM_CORES - 1);
      overflow_set &= NUM_CORES'($urandom);
      if (exclusive && $urandom_range(1)) writer_live[owner] = 1'b1;
      owner_set = exclusive ? (NUM_CORES'(1) << owner) : '0;
      exact_set = is_write ? (readers_live | writer_live) : (writer_live | (readers_live & owner_set));
      all_set = exact_set | (is_write ? overflow_set : (overflow_set & owner_set));
      lookup($sformatf("random %0d", i), is_write, exclusive, owner, readers_live, writer_live,
             overflow_set, all_set, all_set & ~exact_set);
    end

    if (errors == 0) $display("PASS tb_conflict_arb cores %0d", NUM_CORES);
    else $error("FAIL tb_conflict_arb with %0d errors", errors);
    $finish;
  end

endmodule
