// Counter RAM with its accumulators: increments, clears and reads at random,
// steered onto the counter being taken and the counter in flight
`timescale 1ns / 1ps

module tb_rx_counters;

  import tb_ksc_common_pkg::*;

  import ksc_pkg::*;

  // With NUM_LINKS set, the block has the receive build's count at that size
  parameter int unsigned NUM_LINKS = 0;
  parameter int unsigned NUM_PORTS = 0;
  parameter int unsigned NUM_COUNTERS = (NUM_LINKS > 0) ?
      NUM_LINKS * KSC_LINK_COUNTERS + NUM_PORTS * KSC_PORT_COUNTERS : 7;
  parameter int unsigned CYCLES = 40000;

  localparam int unsigned IndexW = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1;

  logic clk;
  logic rst_n;

  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no(rst_n)
  );

  logic [NUM_COUNTERS-1:0] inc;
  logic clear_valid;
  logic [IndexW-1:0] clear_index;
  logic read_valid;
  logic [IndexW-1:0] read_index;
  logic [31:0] read_data;

  ksc_rx_counters #(
      .NUM_COUNTERS(NUM_COUNTERS)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .inc_i        (inc),
      .clear_valid_i(clear_valid),
      .clear_index_i(clear_index),
      .read_valid_i (read_valid),
      .read_index_i (read_index),
      .read_data_o  (read_data)
  );

  longint unsigned model[NUM_COUNTERS];

  // Cases the test must reach
  int unsigned reads;
  int unsigned flight_reads;
  int unsigned stale_flight_reads;
  int unsigned take_clears;
  int unsigned flight_clears;

  function automatic logic [IndexW-1:0] any_counter();
    return IndexW'($urandom % NUM_COUNTERS);
  endfunction

  initial begin
    bit read_open;
    int unsigned read_counter;
    longint unsigned read_expect;
    int unsigned density;
    int unsigned target;
    tb_seed_process(0);

    reads = 0;
    flight_reads = 0;
    stale_flight_reads = 0;
    take_clears = 0;
    flight_clears = 0;
    inc = '0;
    clear_valid = 1'b0;
    clear_index = '0;
    read_valid = 1'b0;
    read_index = '0;
    read_open = 1'b0;
    read_counter = 0;
    read_expect = 0;
    for (int k = 0; k < NUM_COUNTERS; k++) model[k] = 0;

    $display("tb: %0d counters", NUM_COUNTERS);
    u_clock.release_reset(3);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Answer of the read set up in the previous cycle
      if (read_open) begin
        tb_check(read_data == 32'(read_expect), $sformatf(
                 "counter %0d reads %0d, expected %0d", read_counter, read_data, read_expect));
      end

      // Stimulus of this cycle. The density changes every 2,000 cycles, so
      // some counters go quiet and others count in every cycle.
      density = (cycle / 2000) % 3 == 0 ? 100 : ((cycle / 2000) % 3 == 1 ? 40 : 5);
      for (int k = 0; k < NUM_COUNTERS; k++) inc[k] = ($urandom % 100) < density;

      clear_valid = ($urandom % 6) == 0;
      target = $urandom % 3;
      unique case (target)
        0: clear_index = u_dut.robin_q;
        1: clear_index = u_dut.fetch_index_q;
        default: clear_index = any_counter();
      endcase
      // A read follows no read and no clear, as APB transfers do
      read_open  = !read_valid && !clear_valid && ($urandom % 2) == 0;
      read_valid = read_open;
      read_index = ($urandom % 2) == 0 ? u_dut.fetch_index_q : any_counter();
      if (read_open) begin
        reads++;
        read_counter = read_index;
        read_expect  = model[read_index];
        if (u_dut.fetch_valid_q && read_index == u_dut.fetch_index_q) begin
          flight_reads++;
          if (u_dut.flight_stale_q) stale_flight_reads++;
        end
      end
      if (clear_valid && !read_valid && clear_index == u_dut.robin_q) take_clears++;
      if (clear_valid && u_dut.fetch_valid_q && clear_index == u_dut.fetch_index_q) begin
        flight_clears++;
      end

      // Counts after this cycle's edge: a clear wins over an increment
      @(posedge clk);
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (clear_valid && clear_index == IndexW'(k)) model[k] = 0;
        else if (inc[k]) model[k]++;
      end
    end

    // Saturation: once every count is back in the RAM, the RAM words are set
    // just below the top, and every counter counts in every cycle
    @(negedge clk);
    inc = '0;
    clear_valid = 1'b0;
    read_valid = 1'b0;
    read_open = 1'b0;
    repeat (2 * NUM_COUNTERS + 4) @(negedge clk);
    begin
      bit flying;
      int unsigned flight;

      // The write back in flight still carries the old word, so its counter
      // is set again after it
      flying = u_dut.fetch_valid_q;
      flight = u_dut.fetch_index_q;
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        tb_check(u_dut.stale_q[k] == 1'b0 && u_dut.acc_q[k] == '0, "counter not settled");
        model[k] = 64'hFFFF_FF00 + longint'($urandom % 200);
        u_dut.u_ram.gen_array.words_q[k] = 32'(model[k]);
      end
      @(negedge clk);
      if (flying) u_dut.u_ram.gen_array.words_q[flight] = 32'(model[flight]);
    end
    inc = '1;
    for (int unsigned cycle = 0; cycle < 600; cycle++) begin
      read_open  = !read_valid && ($urandom % 2) == 0;
      read_valid = read_open;
      read_index = any_counter();
      if (read_open) begin
        read_counter = read_index;
        read_expect  = model[read_index];
      end
      @(posedge clk);
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (model[k] < 64'hFFFF_FFFF) model[k]++;
      end
      @(negedge clk);
      if (read_open) begin
        tb_check(read_data == 32'(read_expect), $sformatf(
                 "counter %0d reads 0x%08h near the top, expected 0x%08h",
                 read_counter,
                 read_data,
                 read_expect
                 ));
      end
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      tb_check(model[k] == 64'hFFFF_FFFF, "a counter did not reach the top");
    end

    $display(
        "tb: %0d reads, %0d of a counter in flight (%0d of them stale), %0d clears of a counter being taken, %0d of a counter in flight",
        reads, flight_reads, stale_flight_reads, take_clears, flight_clears);
    tb_check(flight_reads > 0 && stale_flight_reads > 0 && take_clears > 0 && flight_clears > 0,
             "a case of the write back was never reached");

    tb_finish();
  end

endmodule
