// ============================================================================
// tb_secded.sv : SECDED correction and detection checks
// ============================================================================
module tb_secded_width #(
    parameter DATA_W = 64,
    parameter WORDS  = 24
);

  localparam CODE_W = DATA_W + 8;

  // ==========================================================================
  // Write and read halves
  // ==========================================================================
  logic [DATA_W-1:0] write_data;
  logic [       7:0] write_check;
  logic [CODE_W-1:0] read_word;
  logic [       7:0] read_check;
  logic [DATA_W-1:0] fixed_data;
  logic [       7:0] fixed_check;
  logic              single;
  logic              double;

  bhn_secded #(
      .DATA_W(DATA_W)
  ) u_write (
      .enc_data       (write_data),
      .enc_check      (write_check),
      .dec_syndrome   (8'd0),
      .dec_data       ({DATA_W{1'b0}}),
      .dec_check      (8'd0),
      .dec_data_fixed (),
      .dec_check_fixed(),
      .dec_single     (),
      .dec_double     ()
  );

  bhn_secded #(
      .DATA_W(DATA_W)
  ) u_read (
      .enc_data       (read_word[DATA_W-1:0]),
      .enc_check      (read_check),
      .dec_syndrome   (read_check ^ read_word[DATA_W+:8]),
      .dec_data       (read_word[DATA_W-1:0]),
      .dec_check      (read_word[DATA_W+:8]),
      .dec_data_fixed (fixed_data),
      .dec_check_fixed(fixed_check),
      .dec_single     (single),
      .dec_double     (double)
  );

  // ==========================================================================
  // Test
  // ==========================================================================
  int errors;
  int reads;

  task automatic fail_check(string what);
    errors++;
    if (errors < 20) $error("width %0d: %s", DATA_W, what);
  endtask

  task automatic read_back(logic [CODE_W-1:0] stored, logic [CODE_W-1:0] flip, int flips);
    read_word = stored ^ flip;
    #1;
    reads++;
    case (flips)
      0:
      if (single || double || ({fixed_check, fixed_data} != stored))
        fail_check($sformatf("clean word %h: single %b double %b", stored, single, double));
      1:
      if (!single || double || ({fixed_check, fixed_data} != stored))
        fail_check($sformatf(
                   "word %h flip %h: single %b double %b fixed %h",
                   stored,
                   flip,
                   single,
                   double,
                   {
                     fixed_check, fixed_data
                   }
                   ));
      default:
      if (single || !double)
        fail_check($sformatf("word %h flips %h: single %b double %b", stored, flip, single, double
                   ));
    endcase
  endtask

  task automatic run();
    logic [CODE_W-1:0] stored;
    errors = 0;
    reads = 0;

    // Initialization writes zeros, which must read back clean
    write_data = '0;
    #1;
    if (write_check != 8'd0) fail_check("zero word has nonzero check bits");

    for (int word = 0; word < WORDS; word++) begin
      for (int part = 0; part < DATA_W; part += 32) write_data[part+:32] = $urandom();
      if (word == 1) write_data = '1;
      #1;
      stored = {write_check, write_data};
      read_back(stored, '0, 0);
      for (int first = 0; first < CODE_W; first++) begin
        read_back(stored, CODE_W'(1) << first, 1);
        for (int second = first + 1; second < CODE_W; second++) begin
          read_back(stored, (CODE_W'(1) << first) | (CODE_W'(1) << second), 2);
        end
      end
    end
  endtask

endmodule

module tb_secded;

  tb_secded_width #(.DATA_W(64)) u_slot64 ();
  tb_secded_width #(.DATA_W(73)) u_slot73 ();

  initial begin
    u_slot64.run();
    u_slot73.run();
    if ((u_slot64.errors == 0) && (u_slot73.errors == 0))
      $display("PASS tb_secded reads %0d", u_slot64.reads + u_slot73.reads);
    else $error("FAIL tb_secded with %0d errors", u_slot64.errors + u_slot73.errors);
    $finish;
  end

endmodule
