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
  // The DMA requester is placed on core 0, and no holder below uses core 0.
  int errors;

  task automatic lookup(
      input string name, input bit write, input bit line_e, input int owner,
      input bit [NUM_CORES-1:0] spec_readers, input bit [NUM_CORES-1:0] spec_writer,
      input bit [NUM_CORES-1:0] overflow_active, input bit [NUM_CORES-1:0] want_aborts,
      input bit [NUM_CORES-1:0] want_false);
    @(negedge clk);
    enable        = 1'b1;
    access_read   = !write;
    access_write  = write;
    dma           = 1'b1;
    transactional = 1'b0;
    src           = '0;
    readers       = spec_readers;
    writer        = spec_writer;
    ovf_active    = overflow_active;
    e_owner       = line_e ? (NUM_CORES'(1) << owner) : '0;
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

    if (errors == 0) $display("PASS tb_conflict_arb cores %0d", NUM_CORES);
    else $error("FAIL tb_conflict_arb with %0d errors", errors);
    $finish;
  end

endmodule
