// Flop FIFO with first-word fall-through and valid/ready on both sides.
// Any depth is allowed, since the pointers wrap at DEPTH - 1. Both flags are
// registered: a full FIFO takes no push even when it pops in the same cycle,
// and push_ready_o stays low in reset and in the first cycle after it.
// clear_i empties the FIFO and drops a push of the same cycle.
`include "ksc_assert.svh"

module ksc_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     WIDTH-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     WIDTH-1:0] pop_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastIndex = PtrWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic push_ready_q;
  logic pop_valid_q;
  logic push;
  logic pop;

  // Handshakes
  assign push_ready_o = push_ready_q;
  assign pop_valid_o = pop_valid_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign pop_data_o = storage_q[read_ptr_q];
  assign count_o = count_q;

  // Next count
  always_comb begin
    count_d = count_q;
    if (clear_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // Pointers, count and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      push_ready_q <= 1'b0;
      pop_valid_q <= 1'b0;
    end else begin
      count_q <= count_d;
      push_ready_q <= (count_d != FullCount);
      pop_valid_q <= (count_d != '0);
      if (clear_i) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (push) begin
          write_ptr_q <= (write_ptr_q == LastIndex) ? '0 : write_ptr_q + 1'b1;
        end
        if (pop) begin
          read_ptr_q <= (read_ptr_q == LastIndex) ? '0 : read_ptr_q + 1'b1;
        end
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {clear_i, push_valid_i, pop_ready_i})
  if (DEPTH < (2 ** CountWidth) - 1) begin : gen_count_bound
    `KSC_ASSERT(CountInRange, count_q <= FullCount)
  end
  `KSC_ASSERT(NoPushWhenFull, push |-> count_q < FullCount)
  `KSC_ASSERT(NoPopWhenEmpty, pop |-> count_q != '0)
  `KSC_ASSERT(ValidMatchesCount, pop_valid_q == (count_q != '0))
  `KSC_ASSERT(ReadyBelowFull, push_ready_q |-> count_q != FullCount)
  `KSC_ASSERT(PointersMatchCount,
              (count_q == '0 || count_q == FullCount) == (write_ptr_q == read_ptr_q))
  `KSC_ASSERT(PopHeldUntilTaken, pop_valid_o && !pop_ready_i && !clear_i |=> pop_valid_o && $stable
                                 (pop_data_o))
  `KSC_COVER(SeenFull, count_q == FullCount)
  `KSC_COVER(PushWhilePop, push && pop)

endmodule
