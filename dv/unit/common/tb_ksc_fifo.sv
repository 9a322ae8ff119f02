// Unit test of ksc_fifo at several depths, with resets through ksc_rst_sync in mid-traffic
module tb_ksc_fifo;

  localparam int unsigned Width = 12;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Resets = 6;
  localparam int unsigned Sizes = 5;
  localparam int unsigned Depths[Sizes] = '{1, 2, 3, 4, 5};

  logic clk;
  logic rst_n_raw;
  int unsigned errors;
  int unsigned sizes_done;
  bit traffic_started;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic expect_equal(input string what, input int got, input int want);
    if (got != want) begin
      errors++;
      $error("%s: got %0d, expected %0d", what, got, want);
    end
  endtask

  for (genvar size = 0; size < Sizes; size++) begin : gen_size
    localparam int unsigned Depth = Depths[size];
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic rst_n;
    logic clear;
    logic push_valid;
    logic push_ready;
    logic [Width-1:0] push_data;
    logic pop_valid;
    logic pop_ready;
    logic [Width-1:0] pop_data;
    logic [CountWidth-1:0] count;
    logic [Width-1:0] model[$];
    bit armed;
    int unsigned pushes;
    int unsigned full_cycles;

    ksc_rst_sync u_rst_sync (
        .clk_i (clk),
        .rst_ni(rst_n_raw),
        .rst_no(rst_n)
    );

    ksc_fifo #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .clear_i     (clear),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );

    // The reset drops both flags at once and the synchronized release comes
    // on the second rising edge after the raw reset rises.
    always @(negedge rst_n_raw) begin
      if (traffic_started) begin
        #1;
        expect_equal($sformatf("depth %0d reset low with input", Depth), int'(rst_n), 0);
        expect_equal("ready in reset", int'(push_ready), 0);
        expect_equal("valid in reset", int'(pop_valid), 0);
      end
    end

    always @(posedge rst_n_raw) begin
      if (traffic_started) begin
        @(posedge clk);
        #1;
        expect_equal($sformatf("depth %0d reset held one edge", Depth), int'(rst_n), 0);
        @(posedge clk);
        #1;
        expect_equal($sformatf("depth %0d reset released", Depth), int'(rst_n), 1);
      end
    end

    initial begin
      tb_ksc_common_pkg::tb_seed_process(1 + size);
      begin : traffic
        bit will_push;
        bit will_pop;
        int unsigned push_bias;
        int unsigned pop_bias;

        clear = 1'b0;
        push_valid = 1'b0;
        pop_ready = 1'b0;
        push_data = '0;
        armed = 1'b0;
        pushes = 0;
        full_cycles = 0;

        for (int unsigned n = 0; n < Cycles; n++) begin
          @(negedge clk);
          if (!rst_n) begin
            model.delete();
            armed = 1'b0;
          end

          // Outputs against the model
          expect_equal($sformatf("depth %0d cycle %0d push_ready", Depth, n), int'(push_ready),
                       int'(armed && model.size() < Depth));
          expect_equal($sformatf("depth %0d cycle %0d pop_valid", Depth, n), int'(pop_valid),
                       int'(model.size() > 0));
          expect_equal($sformatf("depth %0d cycle %0d count", Depth, n), int'(count), model.size());
          if (model.size() > 0) begin
            expect_equal($sformatf("depth %0d cycle %0d pop_data", Depth, n), int'(pop_data),
                         int'(model[0]));
          end
          if (model.size() == Depth) full_cycles++;

          // Traffic phases shift the balance between filling and draining
          push_bias = ((n / 500) % 3 == 0) ? 9 : 5;
          pop_bias = ((n / 500) % 3 == 1) ? 9 : 5;
          push_valid = ($urandom_range(9, 0) < push_bias) || (rst_n && !armed);
          pop_ready = ($urandom_range(9, 0) < pop_bias);
          push_data = Width'($urandom());
          clear = ($urandom_range(999, 0) == 0);

          will_push = push_valid && armed && (model.size() < Depth);
          will_pop = pop_ready && (model.size() > 0);

          @(posedge clk);
          if (!rst_n) begin
            model.delete();
            armed = 1'b0;
          end else begin
            if (clear) begin
              model.delete();
            end else begin
              if (will_pop) void'(model.pop_front());
              if (will_push) begin
                model.push_back(push_data);
                pushes++;
              end
            end
            armed = 1'b1;
          end
        end

        if (full_cycles == 0) begin
          errors++;
          $error("depth %0d never filled", Depth);
        end
        $display("depth %0d: %0d pushes, %0d cycles full", Depth, pushes, full_cycles);
        sizes_done++;
      end
    end
  end

  // Raw resets at random points in mid-traffic, each released on a falling edge
  initial begin
    tb_ksc_common_pkg::tb_seed_process(0);
    errors = 0;
    sizes_done = 0;
    traffic_started = 1'b0;
    // A falling edge, so that a random start state is reset at once
    rst_n_raw = 1'b1;
    #1;
    rst_n_raw = 1'b0;
    repeat (3) @(negedge clk);
    traffic_started = 1'b1;
    rst_n_raw = 1'b1;

    for (int r = 0; r < Resets; r++) begin
      repeat ($urandom_range(Cycles / (Resets + 1), 100)) @(negedge clk);
      #2;
      rst_n_raw = 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge clk);
      rst_n_raw = 1'b1;
    end

    wait (sizes_done == Sizes);
    @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
