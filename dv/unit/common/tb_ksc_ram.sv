// Unit test of ksc_ram_1r1w on the flop path and, with KSC_ASAP7_MACROS, on the tiled macro path
module tb_ksc_ram;

  localparam int unsigned Cycles = 30000;
  localparam int unsigned Shapes = 5;
  localparam int unsigned Depths[Shapes] = '{32, 160, 48, 64, 256};
  localparam int unsigned Widths[Shapes] = '{16, 64, 92, 100, 79};
  // Expected 64x64 tiles per shape with KSC_ASAP7_MACROS, 0 for flops
  localparam int ExpectedTiles[Shapes] = '{0, 3, 2, 2, 8};
  localparam int unsigned RandomWords = 4;

  logic clk;
  logic rst_n;
  bit reset_done;
  int unsigned errors;
  int unsigned shapes_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar shape = 0; shape < Shapes; shape++) begin : gen_shape
    localparam int unsigned Depth = Depths[shape];
    localparam int unsigned Width = Widths[shape];
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic we;
    logic [AddrWidth-1:0] waddr;
    logic [Width-1:0] wdata;
    logic re;
    logic [AddrWidth-1:0] raddr;
    logic [Width-1:0] rdata;
    logic [Width-1:0] model[Depth];
    bit written[Depth];
    logic [Width-1:0] expected;
    bit expected_known;
    int unsigned collisions;
    int unsigned reads;
    logic [31:0] signature;
    logic [32*RandomWords-1:0] random_bits;

    ksc_ram_1r1w #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    // Tile count, as a continuous assignment so that both builds run the same processes
    int tiles_seen;
`ifdef KSC_ASAP7_MACROS
    localparam int TilesWanted = ExpectedTiles[shape];
    if (TilesWanted > 0) begin : gen_tiles
      assign tiles_seen = int'(u_dut.gen_macros.Rows * u_dut.gen_macros.Columns);
    end else begin : gen_flops
      assign tiles_seen = 0;
    end
`else
    localparam int TilesWanted = 0;
    assign tiles_seen = 0;
`endif

    initial begin
      tb_ksc_common_pkg::tb_seed_process(1 + shape);
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      expected_known = 1'b0;
      collisions = 0;
      reads = 0;
      signature = '0;
      foreach (written[i]) written[i] = 1'b0;
      wait (reset_done);
      if (tiles_seen != TilesWanted) begin
        errors++;
        $error("%0dx%0d: %0d tiles, expected %0d", Depth, Width, tiles_seen, TilesWanted);
      end

      for (int unsigned n = 0; n < Cycles; n++) begin
        @(negedge clk);

        // Read data holds from the last read
        if (expected_known && rdata !== expected) begin
          errors++;
          $error("%0dx%0d cycle %0d: read %h, expected %h", Depth, Width, n, rdata, expected);
        end
        if (expected_known) begin
          signature = {signature[30:0], signature[31]};
          for (int unsigned b = 0; b < Width; b += 32) begin
            signature ^= 32'(rdata >> b);
          end
        end

        we = ($urandom_range(3, 0) != 0);
        re = ($urandom_range(2, 0) != 0);
        waddr = AddrWidth'($urandom_range(Depth - 1, 0));
        raddr = ($urandom_range(3, 0) == 0) ? waddr : AddrWidth'($urandom_range(Depth - 1, 0));
        for (int unsigned w = 0; w < RandomWords; w++) begin
          random_bits[32*w+:32] = $urandom();
        end
        wdata = Width'(random_bits);

        @(posedge clk);
        if (re) begin
          expected = model[raddr];
          expected_known = written[raddr];
          reads++;
          if (we && waddr == raddr) collisions++;
        end
        if (we) begin
          model[waddr]   = wdata;
          written[waddr] = 1'b1;
        end
      end

      $display("%0dx%0d: %0d reads, %0d same-address collisions, signature %08h", Depth, Width,
               reads, collisions, signature);
      shapes_done++;
    end
  end

  initial begin
    errors = 0;
    shapes_done = 0;
    // A falling edge, so that a random start state is reset at once
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_done = 1'b1;

    wait (shapes_done == Shapes);
    @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
