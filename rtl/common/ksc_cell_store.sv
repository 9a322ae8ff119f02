// Linked-list queues over one cell RAM with a shared free list.
// Every queue is a singly linked list through a next-pointer array, and a
// free cell is either above the never-used mark or on the recycled list that
// runs through the same array. Counts, flags and the free count take each
// request in the cycle it arrives, while a dequeue reaches the pointers and
// the RAM one cycle later, so the pointer walk stays off the requester's path
// and the data leaves two cycles after deq_valid_i.
// The next pointers are a flop array because an enqueue link, a dequeued-cell
// push and the end of a whole-queue splice can all land in one cycle, which
// takes three write and two read ports. At 256 x 8 or 512 x 9 bits the array
// costs less than the extra RAM macros that the same ports would need.
`include "ksc_assert.svh"

module ksc_cell_store #(
    parameter int unsigned NUM_QUEUES = 8,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned DATA_W = 80,
    localparam int unsigned QueueW = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              enq_valid_i,
    input  logic [    QueueW-1:0]             enq_queue_i,
    input  logic [    DATA_W-1:0]             enq_data_i,
    input  logic                              deq_valid_i,
    input  logic [    QueueW-1:0]             deq_queue_i,
    output logic                              deq_valid_o,
    output logic [    DATA_W-1:0]             deq_data_o,
    input  logic                              free_valid_i,
    input  logic [    QueueW-1:0]             free_queue_i,
    output logic [NUM_QUEUES-1:0][CountW-1:0] occupancy_o,
    output logic [NUM_QUEUES-1:0]             empty_o,
    output logic [NUM_QUEUES-1:0]             two_or_more_o,
    output logic [    CountW-1:0]             free_count_o
);

  localparam logic [CountW-1:0] FullCount = CountW'(DEPTH);

  // Counted state
  logic [NUM_QUEUES-1:0][CountW-1:0] count_q;
  logic [NUM_QUEUES-1:0][CountW-1:0] count_d;
  logic [CountW-1:0] free_count_q;
  logic [CountW-1:0] free_count_d;
  logic [CountW-1:0] freed_cells;

  // Flags of the previous cycle and what happened in it
  logic [NUM_QUEUES-1:0] was_zero_q;
  logic [NUM_QUEUES-1:0] was_one_q;
  logic [NUM_QUEUES-1:0] was_two_q;
  logic [NUM_QUEUES-1:0] enq_seen_q;
  logic [NUM_QUEUES-1:0] deq_seen_q;
  logic [NUM_QUEUES-1:0] free_seen_q;

  // Pointer stage
  logic pop_valid_q;
  logic [QueueW-1:0] pop_queue_q;
  logic [NUM_QUEUES-1:0][AddrW-1:0] head_q;
  logic [NUM_QUEUES-1:0][AddrW-1:0] head_d;
  logic [NUM_QUEUES-1:0][AddrW-1:0] tail_q;
  logic [NUM_QUEUES-1:0][AddrW-1:0] tail_d;
  logic [AddrW-1:0] next_q[DEPTH];
  logic [AddrW-1:0] recycled_head_q;
  logic [AddrW-1:0] recycled_head_d;
  logic [CountW-1:0] recycled_q;
  logic [CountW-1:0] recycled_d;
  logic [CountW-1:0] fresh_q;
  logic read_valid_q;

  logic [AddrW-1:0] pop_cell;
  logic [AddrW-1:0] pop_next;
  logic [AddrW-1:0] recycled_next;
  logic [AddrW-1:0] recycled_rest;
  logic [AddrW-1:0] new_cell;
  logic fresh_left;
  logic take_popped;
  logic take_fresh;
  logic take_recycled;
  logic push_popped;
  logic splice;
  logic [AddrW-1:0] splice_first;
  logic [AddrW-1:0] splice_last;
  logic link;
  logic [AddrW-1:0] link_cell;

  // Requests as counted
  assign freed_cells = free_valid_i ? count_q[free_queue_i] : '0;

  always_comb begin
    free_count_d = free_count_q + freed_cells;
    if (enq_valid_i && !deq_valid_i) begin
      free_count_d = free_count_d - 1'b1;
    end else if (deq_valid_i && !enq_valid_i) begin
      free_count_d = free_count_d + 1'b1;
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_count
    logic enq_here;
    logic deq_here;
    logic free_here;

    assign enq_here  = enq_valid_i && (enq_queue_i == QueueW'(q));
    assign deq_here  = deq_valid_i && (deq_queue_i == QueueW'(q));
    assign free_here = free_valid_i && (free_queue_i == QueueW'(q));

    // A free empties the queue before the same cycle's enqueue lands in it
    always_comb begin
      count_d[q] = free_here ? '0 : count_q[q];
      if (enq_here && !deq_here) begin
        count_d[q] = count_d[q] + 1'b1;
      end else if (deq_here && !enq_here) begin
        count_d[q] = count_d[q] - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[q] <= '0;
        was_zero_q[q] <= 1'b1;
        was_one_q[q] <= 1'b0;
        was_two_q[q] <= 1'b0;
        enq_seen_q[q] <= 1'b0;
        deq_seen_q[q] <= 1'b0;
        free_seen_q[q] <= 1'b0;
      end else begin
        count_q[q] <= count_d[q];
        was_zero_q[q] <= (count_q[q] == CountW'(0));
        was_one_q[q] <= (count_q[q] == CountW'(1));
        was_two_q[q] <= (count_q[q] == CountW'(2));
        enq_seen_q[q] <= enq_here;
        deq_seen_q[q] <= deq_here;
        free_seen_q[q] <= free_here;
      end
    end

    // Flags of the current count, built from registers only so that no
    // adder sits between a dequeue and the next request.
    logic was_more;

    assign was_more = !was_zero_q[q] && !was_one_q[q] && !was_two_q[q];
    assign empty_o[q] = !enq_seen_q[q] &&
        (free_seen_q[q] || was_zero_q[q] || (was_one_q[q] && deq_seen_q[q]));
    assign two_or_more_o[q] = !free_seen_q[q] &&
        (was_more || (was_two_q[q] && (enq_seen_q[q] || !deq_seen_q[q])) ||
         (was_one_q[q] && enq_seen_q[q] && !deq_seen_q[q]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= FullCount;
      pop_valid_q  <= 1'b0;
      pop_queue_q  <= '0;
      read_valid_q <= 1'b0;
    end else begin
      free_count_q <= free_count_d;
      pop_valid_q  <= deq_valid_i;
      pop_queue_q  <= deq_queue_i;
      read_valid_q <= pop_valid_q;
    end
  end

  assign occupancy_o = count_q;
  assign free_count_o = free_count_q;

  // Cell taken by an enqueue
  assign pop_cell = head_q[pop_queue_q];
  assign pop_next = next_q[pop_cell];
  assign recycled_next = next_q[recycled_head_q];
  assign fresh_left = (fresh_q != FullCount);

  // The cell popped this cycle goes straight to an enqueue; the RAM returns
  // its old contents for the read of the same address.
  assign take_popped = enq_valid_i && pop_valid_q;
  assign take_fresh = enq_valid_i && !pop_valid_q && fresh_left;
  assign take_recycled = enq_valid_i && !pop_valid_q && !fresh_left;
  assign push_popped = pop_valid_q && !enq_valid_i;

  always_comb begin
    if (take_popped) begin
      new_cell = pop_cell;
    end else if (take_fresh) begin
      new_cell = fresh_q[AddrW-1:0];
    end else begin
      new_cell = recycled_head_q;
    end
  end

  // Whole-queue splice onto the recycled list
  assign splice = free_valid_i && (count_q[free_queue_i] != CountW'(0));
  assign splice_first = (pop_valid_q && (pop_queue_q == free_queue_i)) ? pop_next :
      head_q[free_queue_i];
  assign splice_last = tail_q[free_queue_i];
  assign recycled_rest = take_recycled ? recycled_next : recycled_head_q;

  always_comb begin
    if (push_popped) begin
      recycled_head_d = pop_cell;
    end else if (splice) begin
      recycled_head_d = splice_first;
    end else if (take_recycled) begin
      recycled_head_d = recycled_next;
    end else begin
      recycled_head_d = recycled_head_q;
    end
  end

  always_comb begin
    recycled_d = recycled_q;
    if (splice) begin
      recycled_d = recycled_d + count_q[free_queue_i];
    end
    if (push_popped) begin
      recycled_d = recycled_d + 1'b1;
    end else if (take_recycled) begin
      recycled_d = recycled_d - 1'b1;
    end
  end

  // Enqueue link behind the old tail
  assign link = enq_valid_i && (count_q[enq_queue_i] != CountW'(0)) &&
      !(free_valid_i && (free_queue_i == enq_queue_i));
  assign link_cell = tail_q[enq_queue_i];

  // Heads and tails
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_list
    logic enq_here;
    logic free_here;
    logic pop_here;
    logic starts_empty;

    assign enq_here = enq_valid_i && (enq_queue_i == QueueW'(q));
    assign free_here = free_valid_i && (free_queue_i == QueueW'(q));
    assign pop_here = pop_valid_q && (pop_queue_q == QueueW'(q));
    assign starts_empty = (count_q[q] == CountW'(0)) || free_here;

    always_comb begin
      head_d[q] = head_q[q];
      if (enq_here && starts_empty) begin
        head_d[q] = new_cell;
      end else if (pop_here && !starts_empty) begin
        head_d[q] = pop_next;
      end
    end

    assign tail_d[q] = enq_here ? new_cell : tail_q[q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      recycled_head_q <= '0;
      recycled_q <= '0;
      fresh_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      recycled_head_q <= recycled_head_d;
      recycled_q <= recycled_d;
      if (take_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
    end
  end

  // Next pointers: a pointer is read only after it was written, so the
  // array needs no reset.
  always_ff @(posedge clk_i) begin
    if (link) begin
      next_q[link_cell] <= new_cell;
    end
    if (push_popped) begin
      next_q[pop_cell] <= splice ? splice_first : recycled_head_q;
    end
    if (splice) begin
      next_q[splice_last] <= recycled_rest;
    end
  end

  // Cell data
  ksc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (enq_valid_i),
      .waddr_i(new_cell),
      .wdata_i(enq_data_i),
      .re_i   (pop_valid_q),
      .raddr_i(pop_cell),
      .rdata_o(deq_data_o)
  );

  assign deq_valid_o = read_valid_q;

  // Assertions
`ifndef SYNTHESIS
  function automatic int unsigned cells_in_queues(input logic [NUM_QUEUES-1:0][CountW-1:0] counts);
    int unsigned total;
    total = 0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      total += int'(counts[q]);
    end
    return total;
  endfunction

  logic [NUM_QUEUES-1:0] count_is_zero;
  logic [NUM_QUEUES-1:0] count_is_many;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : gen_flag_check
    assign count_is_zero[q] = (count_q[q] == CountW'(0));
    assign count_is_many[q] = (count_q[q] > CountW'(1));
  end

  `KSC_ASSERT_KNOWN(ControlKnown, {enq_valid_i, deq_valid_i, free_valid_i})
  `KSC_ASSERT(EnqQueueInRange, enq_valid_i |-> (int'(enq_queue_i) < NUM_QUEUES))
  `KSC_ASSERT(DeqQueueInRange, deq_valid_i |-> (int'(deq_queue_i) < NUM_QUEUES))
  `KSC_ASSERT(FreeQueueInRange, free_valid_i |-> (int'(free_queue_i) < NUM_QUEUES))
  `KSC_ASSERT(EnqNeedsFreeCell, enq_valid_i |-> (free_count_q != CountW'(0)))
  `KSC_ASSERT(DeqNeedsCell, deq_valid_i |-> (count_q[deq_queue_i] != CountW'(0)))
  `KSC_ASSERT(FreeNotDequeued, (free_valid_i && deq_valid_i) |-> (free_queue_i != deq_queue_i))
  `KSC_ASSERT(CellsConserved, (int'(free_count_q) + cells_in_queues(count_q)) == DEPTH)
  `KSC_ASSERT(FreeCellsAccounted,
              int'(free_count_q) == DEPTH - int'(fresh_q) + int'(recycled_q) + int'(pop_valid_q))
  `KSC_ASSERT(RecycledPopNeedsCell, take_recycled |-> (recycled_q != CountW'(0)))
  `KSC_ASSERT(EmptyFlagExact, empty_o == count_is_zero)
  `KSC_ASSERT(TwoOrMoreFlagExact, two_or_more_o == count_is_many)
  `KSC_ASSERT(LinkAndPushApart, (link && push_popped) |-> (link_cell != pop_cell))
  `KSC_ASSERT(LinkAndSpliceApart, (link && splice) |-> (link_cell != splice_last))
  `KSC_ASSERT(PushAndSpliceApart, (push_popped && splice) |-> (pop_cell != splice_last))
`endif

endmodule
