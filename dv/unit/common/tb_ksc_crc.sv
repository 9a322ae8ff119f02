// Unit test of the CRC functions and of ksc_crc32 at 1, 2 and 4 bytes per cycle
module tb_ksc_crc;
  import ksc_crc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Messages = 400;
  localparam int unsigned MaxLength = 120;
  localparam int unsigned Lanes = 3;
  localparam int unsigned LaneBytes[Lanes] = '{1, 2, 4};

  logic clk;
  logic rst_n;
  bit reset_done;
  int unsigned errors;
  int unsigned lanes_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic [31:0] package_crc32(input byte unsigned message[$]);
    logic [31:0] crc;
    crc = Crc32Init;
    foreach (message[n]) crc = crc32_update_byte(crc, message[n]);
    return crc32_finalize(crc);
  endfunction

  function automatic logic [7:0] package_crc8(input byte unsigned message[$]);
    logic [7:0] crc;
    crc = Crc8Init;
    foreach (message[n]) crc = crc8_update_byte(crc, message[n]);
    return crc;
  endfunction

  task automatic expect_equal(input string what, input logic [31:0] got, input logic [31:0] want);
    if (got !== want) begin
      errors++;
      $error("%s: got %08h, expected %08h", what, got, want);
    end
  endtask

  // Fixed vectors: zlib.crc32 values and the catalogue check values of
  // CRC-7/MMC and CRC-8/SMBUS over the ASCII string "123456789"
  task automatic check_fixed_vectors();
    byte unsigned digits[$];
    byte unsigned counting[$];
    byte unsigned name[$];
    byte unsigned zero[$];
    byte unsigned empty[$];
    logic [6:0] crc7_state;

    digits = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    name   = '{"K", "a", "g", "u", "-", "S", "C", "L"};
    zero   = '{8'h00};
    for (int i = 0; i < 256; i++) counting.push_back(byte'(i));

    expect_equal("crc32 digits", package_crc32(digits), 32'hCBF4_3926);
    expect_equal("crc32 empty", package_crc32(empty), 32'h0000_0000);
    expect_equal("crc32 zero byte", package_crc32(zero), 32'hD202_EF8D);
    expect_equal("crc32 counting", package_crc32(counting), 32'h2905_8C73);
    expect_equal("crc32 name", package_crc32(name), 32'h804B_E0A9);
    expect_equal("reference crc32 digits", ref_crc32(digits), 32'hCBF4_3926);

    crc7_state = Crc7Init;
    foreach (digits[n]) begin
      for (int i = 7; i >= 0; i--) crc7_state = crc7_update_bit(crc7_state, digits[n][i]);
    end
    expect_equal("crc7 digits", 32'(crc7_state), 32'h75);
    expect_equal("crc8 digits", 32'(package_crc8(digits)), 32'hF4);
    expect_equal("reference crc8 digits", 32'(ref_crc8(digits)), 32'hF4);
  endtask

  task automatic check_random_functions();
    for (int n = 0; n < 2000; n++) begin
      logic [32:0] fields;
      byte unsigned message[$];
      int unsigned length;

      fields = 33'({$urandom(), $urandom()});
      expect_equal($sformatf("crc7 %09h", fields), 32'(crc7(fields)), 32'(ref_crc7(fields)));

      message.delete();
      length = $urandom_range(12, 0);
      for (int i = 0; i < length; i++) message.push_back(byte'($urandom()));
      expect_equal("crc8 random", 32'(package_crc8(message)), 32'(ref_crc8(message)));
      expect_equal("crc32 random", package_crc32(message), ref_crc32(message));
    end
  endtask

  // Module instances, each fed its own random messages
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    localparam int unsigned Bytes = LaneBytes[lane];

    logic start;
    logic [Bytes-1:0] valid;
    logic [8*Bytes-1:0] data;
    logic [31:0] state;
    logic [31:0] crc;

    ksc_crc32 #(
        .BYTES(Bytes)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .start_i(start),
        .valid_i(valid),
        .data_i (data),
        .state_o(state),
        .crc_o  (crc)
    );

    initial begin
      tb_seed_process(1 + lane);
      start = 1'b0;
      valid = '0;
      data  = '0;
      wait (reset_done);

      for (int m = 0; m < Messages; m++) begin
        byte unsigned message[$];
        int unsigned  beats;

        message.delete();
        beats = $urandom_range(MaxLength / Bytes, 0);
        for (int beat = 0; beat <= beats; beat++) begin
          @(negedge clk);
          start = (beat == 0);
          for (int b = 0; b < Bytes; b++) begin
            data[8*b+:8] = 8'($urandom());
            valid[b] = ($urandom_range(3, 0) != 0);
            if (valid[b]) message.push_back(data[8*b+:8]);
          end
        end

        @(negedge clk);
        start = 1'b0;
        valid = '0;
        expect_equal($sformatf("ksc_crc32 x%0d message %0d (%0d bytes)", Bytes, m, message.size()),
                     crc, ref_crc32(message));
        expect_equal("running state", state, ~crc);
      end

      lanes_done++;
    end
  end

  initial begin
    tb_seed_process(0);
    errors = 0;
    lanes_done = 0;
    // A falling edge, so that a random start state is reset at once
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    check_fixed_vectors();
    check_random_functions();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_done = 1'b1;

    wait (lanes_done == Lanes);
    @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
