// Saturating 32-bit event counters held in a RAM. Each counter gathers its
// increments in a small accumulator, and a round robin takes one counter per
// cycle: its accumulator is moved into a flight register while the RAM is
// read, and the sum goes back to the RAM in the next cycle. A clear zeroes the
// accumulator and marks the RAM value stale until the next write back, so the
// RAM write port has one user. A register read takes the RAM read port in the
// transfer's setup phase and adds the accumulator and any count in flight, so
// reads are exact.
`include "ksc_assert.svh"

module ksc_rx_counters #(
    parameter int unsigned NUM_COUNTERS = 160,
    localparam int unsigned IndexW = (NUM_COUNTERS > 1) ? $clog2(NUM_COUNTERS) : 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [NUM_COUNTERS-1:0] inc_i,
    input  logic                    clear_valid_i,
    input  logic [      IndexW-1:0] clear_index_i,
    input  logic                    read_valid_i,
    input  logic [      IndexW-1:0] read_index_i,
    output logic [            31:0] read_data_o
);

  localparam int unsigned CountW = 32;
  // A register read steals the read port at most every other cycle, so every
  // counter is written back within 2 * NUM_COUNTERS + 1 cycles
  localparam int unsigned MaxLag = 2 * NUM_COUNTERS + 1;
  localparam int unsigned AccW = $clog2(MaxLag + 1);
  localparam logic [IndexW-1:0] LastIndex = IndexW'(NUM_COUNTERS - 1);

  localparam int unsigned LowW = AccW + 1;
  localparam int unsigned HighW = CountW - LowW;

  // The RAM word arrives late, so the upper bits are incremented and checked
  // for saturation beside the low add, which then only picks the result
  function automatic logic [CountW-1:0] add_saturate(input logic [CountW-1:0] value,
                                                     input logic [AccW:0] increment);
    logic [LowW:0] low;
    logic [HighW-1:0] high;
    logic [HighW-1:0] high_next;
    logic high_full;
    low = {1'b0, value[LowW-1:0]} + {1'b0, increment};
    high = value[CountW-1:LowW];
    high_next = high + 1'b1;
    high_full = &high;
    if (!low[LowW]) begin
      return {high, low[LowW-1:0]};
    end
    return high_full ? '1 : {high_next, low[LowW-1:0]};
  endfunction

  logic [NUM_COUNTERS-1:0][AccW-1:0] acc_q;
  // Counters start stale, so the first write back initializes the RAM
  logic [NUM_COUNTERS-1:0] stale_q;

  // Read port: register reads first, then the round robin
  logic read_taken;
  logic read_taken_q;
  logic [IndexW-1:0] robin_q;
  logic fetch_valid_q;
  logic [IndexW-1:0] fetch_index_q;
  logic [CountW-1:0] ram_rdata;

  assign read_taken = read_valid_i && !read_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_taken_q <= 1'b0;
      robin_q <= '0;
      fetch_valid_q <= 1'b0;
      fetch_index_q <= '0;
    end else begin
      read_taken_q  <= read_taken;
      fetch_valid_q <= !read_taken;
      if (!read_taken) begin
        fetch_index_q <= robin_q;
        robin_q <= (robin_q == LastIndex) ? '0 : robin_q + 1'b1;
      end
    end
  end

  // Accumulator selection. The counter count need not be a power of two, so
  // the selection is an AND-OR over the counters that gives zero past the end.
  logic [AccW-1:0] take_acc;
  logic take_stale;
  logic [AccW-1:0] read_acc;
  logic read_stale;

  always_comb begin
    take_acc   = '0;
    take_stale = 1'b0;
    read_acc   = '0;
    read_stale = 1'b0;
    for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
      if (robin_q == IndexW'(k)) begin
        take_acc   = acc_q[k];
        take_stale = stale_q[k];
      end
      if (read_index_i == IndexW'(k)) begin
        read_acc   = acc_q[k];
        read_stale = stale_q[k];
      end
    end
  end

  // Counts in flight between the take and the write back. A clear of the
  // counter in the cycle it is taken leaves nothing in flight.
  logic take;
  logic take_cleared;
  logic [AccW-1:0] flight_acc_q;
  logic flight_stale_q;

  assign take = !read_taken;
  assign take_cleared = clear_valid_i && (clear_index_i == robin_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_acc_q   <= '0;
      flight_stale_q <= 1'b1;
    end else if (take) begin
      flight_acc_q   <= take_cleared ? '0 : take_acc;
      flight_stale_q <= take_cleared || take_stale;
    end
  end

  // Write back
  logic [CountW-1:0] write_data;

  assign write_data = flight_stale_q ? CountW'(flight_acc_q) : add_saturate(
      ram_rdata, (AccW + 1)'(flight_acc_q)
  );

  ksc_ram_1r1w #(
      .DEPTH(NUM_COUNTERS),
      .WIDTH(CountW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (fetch_valid_q),
      .waddr_i(fetch_index_q),
      .wdata_i(write_data),
      .re_i   (1'b1),
      .raddr_i(read_taken ? read_index_i : robin_q),
      .rdata_o(ram_rdata)
  );

  // Accumulators. A taken counter's RAM word is good from the write back on,
  // and a read in between finds the count in flight.
  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : gen_acc
    logic clear;
    logic taken;

    assign clear = clear_valid_i && (clear_index_i == IndexW'(k));
    assign taken = take && (robin_q == IndexW'(k));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_q[k]   <= '0;
        stale_q[k] <= 1'b1;
      end else if (clear) begin
        acc_q[k]   <= '0;
        stale_q[k] <= 1'b1;
      end else if (taken) begin
        acc_q[k]   <= AccW'(inc_i[k]);
        stale_q[k] <= 1'b0;
      end else begin
        acc_q[k] <= acc_q[k] + AccW'(inc_i[k]);
      end
    end

    `KSC_ASSERT(AccumulatorBound, !(acc_q[k] == '1 && inc_i[k] && !clear && !taken))
  end

  // Register read. The RAM returns the word from before a write back in the
  // same cycle, so a counter in flight adds its flight count to the read.
  logic flight_hit;
  logic stale_read_q;
  logic [AccW:0] acc_read_q;

  assign flight_hit = fetch_valid_q && (fetch_index_q == read_index_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_read_q <= 1'b0;
      acc_read_q   <= '0;
    end else if (read_taken) begin
      stale_read_q <= flight_hit ? flight_stale_q : read_stale;
      acc_read_q   <= (AccW + 1)'(read_acc) + (flight_hit ? (AccW + 1)'(flight_acc_q) : '0);
    end
  end

  assign read_data_o = stale_read_q ? CountW'(acc_read_q) : add_saturate(ram_rdata, acc_read_q);

  // Assertions
  `KSC_ASSERT_KNOWN(IncrementsKnown, inc_i)
  `KSC_ASSERT_KNOWN(ControlKnown, {clear_valid_i, read_valid_i})
  `KSC_ASSERT(ClearIndexRange, clear_valid_i |-> clear_index_i <= LastIndex)
  `KSC_ASSERT(ReadIndexRange, read_valid_i |-> read_index_i <= LastIndex)
  `KSC_ASSERT(ReadsApart, read_valid_i |=> !read_valid_i)
  `KSC_COVER(ReadDuringWriteBack, read_taken && flight_hit)
  `KSC_COVER(ClearWhileTaken, take && take_cleared)

  if (NUM_COUNTERS < 2) begin : gen_size_check
    $error("ksc_rx_counters needs at least two counters");
  end

endmodule
