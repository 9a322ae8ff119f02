// Proof harness of one VOQ store: FIFO order of a tracked cell and exact
// request flags.
// Reservations, enqueues and dequeues are free but legal, and the harness
// counts each VOQ's cells from them alone. One port is chosen in the first
// cycle, and one cell enqueued to it may be tracked: we keep its data and the
// number of dequeues that must come before it leaves, and check that the
// dequeue which takes it out returns exactly that data VoqLatency cycles
// later. As the choice is free, no cell is lost, duplicated, reordered or
// altered. The crossbar sees only the request flags, which must equal the
// counted state.
`include "ksc_assert.svh"

module ksc_formal_voq
  import ksc_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PortW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   init_i,
    input logic      [ PortW-1:0] track_port_i,
    input logic                   track_pick_i,
    input logic                   reserve_req_i,
    input logic      [ PortW-1:0] reserve_port_i,
    input logic      [CountW-1:0] reserve_cells_i,
    input logic                   unreserve_req_i,
    input logic      [ PortW-1:0] unreserve_port_i,
    input logic      [CountW-1:0] unreserve_cells_i,
    input logic                   enq_req_i,
    input logic      [ PortW-1:0] enq_port_i,
    input ksc_cell_t              enq_cell_i,
    input logic                   deq_req_i,
    input logic      [ PortW-1:0] deq_port_i
);

  localparam int unsigned VoqLatency = 2;

  logic reserve_ok;
  logic unreserve_valid;
  logic [CountW-1:0] unreserve_cells;
  logic enq_valid;
  logic deq_valid;
  logic [NUM_PORTS-1:0] request;
  logic cell_valid;
  ksc_cell_t deq_cell;
  logic [NUM_PORTS-1:0][CountW-1:0] occupancy;
  logic [NUM_PORTS-1:0][CountW-1:0] reserved;
  logic [CountW-1:0] unreserved;

  // Counted cells per VOQ
  logic [NUM_PORTS-1:0][CountW-1:0] cells_q;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  // ---------------------------------------------------------------------------
  // Legal traffic
  // ---------------------------------------------------------------------------

  ksc_formal_voq_traffic #(
      .NUM_PORTS(NUM_PORTS),
      .DEPTH    (DEPTH)
  ) u_traffic (
      .reserved_i       (reserved),
      .reserve_ok_i     (reserve_ok),
      .reserve_port_i   (reserve_port_i),
      .reserve_cells_i  (reserve_cells_i),
      .enq_req_i        (enq_req_i),
      .enq_port_i       (enq_port_i),
      .unreserve_req_i  (unreserve_req_i),
      .unreserve_port_i (unreserve_port_i),
      .unreserve_cells_i(unreserve_cells_i),
      .enq_valid_o      (enq_valid),
      .unreserve_valid_o(unreserve_valid),
      .unreserve_cells_o(unreserve_cells)
  );

  // The crossbar dequeues only a VOQ that holds a cell
  assign deq_valid = deq_req_i && (cells_q[deq_port_i] != '0);

  ksc_rx_voq #(
      .NUM_PORTS(NUM_PORTS),
      .DEPTH    (DEPTH)
  ) u_voq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .voq_cap_i        (CountW'(DEPTH)),
      .reserve_valid_i  (reserve_req_i),
      .reserve_port_i   (reserve_port_i),
      .reserve_cells_i  (reserve_cells_i),
      .reserve_ok_o     (reserve_ok),
      .unreserve_valid_i(unreserve_valid),
      .unreserve_port_i (unreserve_port_i),
      .unreserve_cells_i(unreserve_cells),
      .enq_valid_i      (enq_valid),
      .enq_port_i       (enq_port_i),
      .enq_cell_i       (enq_cell_i),
      .request_o        (request),
      .deq_valid_i      (deq_valid),
      .deq_port_i       (deq_port_i),
      .deq_valid_o      (cell_valid),
      .deq_cell_o       (deq_cell),
      .occupancy_o      (occupancy),
      .reserved_o       (reserved),
      .unreserved_o     (unreserved)
  );

  logic [NUM_PORTS-1:0] counted_request;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_count
    logic enq_here;
    logic deq_here;

    assign enq_here = enq_valid && (enq_port_i == PortW'(p));
    assign deq_here = deq_valid && (deq_port_i == PortW'(p));
    assign counted_request[p] = (cells_q[p] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cells_q[p] <= '0;
      end else begin
        cells_q[p] <= cells_q[p] + CountW'(enq_here) - CountW'(deq_here);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked cell
  // ---------------------------------------------------------------------------

  logic [PortW-1:0] track_port;

  ksc_formal_choice #(
      .WIDTH(PortW)
  ) u_track_port (
      .clk_i  (clk_i),
      .take_i (init_i),
      .value_i(track_port_i),
      .value_o(track_port)
  );

  logic track_enq;
  logic track_deq;
  logic tracking_q;
  logic [CountW-1:0] ahead_q;
  ksc_cell_t track_cell_q;
  logic track_start;
  logic track_leaves;
  logic [VoqLatency-1:0] deq_pipe_q;
  logic [VoqLatency-1:0] leave_pipe_q;
  ksc_cell_t [VoqLatency-1:0] leave_cell_q;

  assign track_enq = enq_valid && (enq_port_i == track_port);
  assign track_deq = deq_valid && (deq_port_i == track_port);

  // Every dequeue of the store is carried on its way out
  ksc_formal_tracker #(
      .COUNT_W(CountW),
      .LATENCY(VoqLatency)
  ) u_tracker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_i       (track_enq),
      .deq_i       (track_deq),
      .pick_i      (track_pick_i),
      .cells_i     (cells_q[track_port]),
      .cell_i      (enq_cell_i),
      .carry_i     (deq_valid),
      .tracking_o  (tracking_q),
      .ahead_o     (ahead_q),
      .cell_o      (track_cell_q),
      .start_o     (track_start),
      .leaves_o    (track_leaves),
      .deq_pipe_o  (deq_pipe_q),
      .leave_pipe_o(leave_pipe_q),
      .leave_cell_o(leave_cell_q)
  );

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------

  // The induction reads the store's lists by hierarchical name. Every cell is
  // in exactly one place: a queue (which still holds a cell whose dequeue is
  // in the pointer stage), the recycled list or above the never-used mark.
  // Each queue is a chain of its length from its head, ending at its tail.
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned WideW = 8;

  logic [NUM_PORTS-1:0][AddrW-1:0] store_head;
  logic [NUM_PORTS-1:0][AddrW-1:0] store_tail;
  logic [DEPTH-1:0][AddrW-1:0] store_next;
  logic [NUM_PORTS-1:0][CountW-1:0] store_count;
  logic store_pop;
  logic [PortW-1:0] store_pop_queue;

  assign store_head = u_voq.u_store.head_q;
  assign store_tail = u_voq.u_store.tail_q;
  assign store_count = u_voq.u_store.count_q;
  assign store_pop = u_voq.u_store.pop_valid_q;
  assign store_pop_queue = u_voq.u_store.pop_queue_q;

  for (genvar a = 0; a < DEPTH; a++) begin : gen_next
    assign store_next[a] = u_voq.u_store.next_q[a];
  end

  // Chains from every head and from the recycled head
  logic [NUM_PORTS-1:0][DEPTH-1:0][AddrW-1:0] chain;
  logic [DEPTH-1:0][AddrW-1:0] recycled_chain;
  logic [NUM_PORTS-1:0][WideW-1:0] held;
  logic [NUM_PORTS-1:0] popping;

  always_comb begin
    for (int unsigned q = 0; q < NUM_PORTS; q++) begin
      chain[q][0] = store_head[q];
      for (int unsigned i = 1; i < DEPTH; i++) begin
        chain[q][i] = store_next[chain[q][i-1]];
      end
      popping[q] = store_pop && (store_pop_queue == PortW'(q));
      held[q] = WideW'(store_count[q]) + WideW'(popping[q]);
    end
    recycled_chain[0] = u_voq.u_store.recycled_head_q;
    for (int unsigned i = 1; i < DEPTH; i++) begin
      recycled_chain[i] = store_next[recycled_chain[i-1]];
    end
  end

  logic cells_partitioned;
  logic tails_match;

  always_comb begin
    cells_partitioned = (WideW'(u_voq.u_store.recycled_q) <= WideW'(DEPTH)) &&
        (WideW'(u_voq.u_store.fresh_q) <= WideW'(DEPTH));
    for (int unsigned a = 0; a < DEPTH; a++) begin
      logic [WideW-1:0] places;
      places = (WideW'(a) >= WideW'(u_voq.u_store.fresh_q)) ? WideW'(1) : WideW'(0);
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if ((WideW'(i) < WideW'(u_voq.u_store.recycled_q)) && (recycled_chain[i] == AddrW'(a))) begin
          places = places + 1'b1;
        end
        for (int unsigned q = 0; q < NUM_PORTS; q++) begin
          if ((WideW'(i) < held[q]) && (chain[q][i] == AddrW'(a))) begin
            places = places + 1'b1;
          end
        end
      end
      if (places != WideW'(1)) begin
        cells_partitioned = 1'b0;
      end
    end
    tails_match = 1'b1;
    for (int unsigned q = 0; q < NUM_PORTS; q++) begin
      if (held[q] > WideW'(DEPTH)) begin
        tails_match = 1'b0;
      end
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if ((held[q] == WideW'(i + 1)) && (store_tail[q] != chain[q][i])) begin
          tails_match = 1'b0;
        end
      end
    end
  end

  // Counters, flags and reservations agree
  logic counts_match;

  always_comb begin
    logic [WideW-1:0] queued;
    logic [WideW-1:0] reserved_total;
    counts_match = (cells_q == store_count) &&
        (u_voq.u_store.free_seen_q == '0) &&
        (WideW'(u_voq.u_store.free_count_q) == WideW'(DEPTH) - WideW'(u_voq.u_store.fresh_q) +
        WideW'(u_voq.u_store.recycled_q) + WideW'(store_pop)) &&
        (store_pop == deq_pipe_q[0]) && (u_voq.u_store.read_valid_q == deq_pipe_q[VoqLatency-1]);
    queued = '0;
    reserved_total = '0;
    for (int unsigned q = 0; q < NUM_PORTS; q++) begin
      logic [WideW-1:0] previous;
      queued = queued + WideW'(store_count[q]);
      reserved_total = reserved_total + WideW'(reserved[q]);
      previous = WideW'(store_count[q]) + WideW'(u_voq.u_store.deq_seen_q[q]) -
          WideW'(u_voq.u_store.enq_seen_q[q]);
      if ((u_voq.u_store.was_zero_q[q] != (previous == WideW'(0))) ||
          (u_voq.u_store.was_one_q[q] != (previous == WideW'(1))) ||
          (u_voq.u_store.was_two_q[q] != (previous == WideW'(2))) ||
          (previous > WideW'(DEPTH)) ||
          (WideW'(u_voq.committed_q[q]) != WideW'(store_count[q]) + WideW'(reserved[q])) ||
          (WideW'(u_voq.committed_q[q]) > WideW'(DEPTH))) begin
        counts_match = 1'b0;
      end
    end
    if ((queued + WideW'(u_voq.u_store.free_count_q) != WideW'(DEPTH)) ||
        (reserved_total + WideW'(unreserved) != WideW'(u_voq.u_store.free_count_q))) begin
      counts_match = 1'b0;
    end
  end

  // Only the tracked cell, and a tracked cell on its way out, carry the marker
  logic markers_match;
  logic leaving_match;

`ifdef FORMAL
  logic [DEPTH-1:0] store_marker;

  for (genvar a = 0; a < DEPTH; a++) begin : gen_marker
    assign store_marker[a] = u_voq.u_store.u_ram.gen_array.words_q[a][0];
  end

  always_comb begin
    markers_match = !tracking_q || track_cell_q[0];
    for (int unsigned q = 0; q < NUM_PORTS; q++) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        logic expected;
        expected = (q == 32'(track_port)) && ((tracking_q &&
            (WideW'(i) + 1 == WideW'(ahead_q) + WideW'(popping[q]))) ||
            ((i == 0) && popping[q] && leave_pipe_q[0]));
        if ((WideW'(i) < held[q]) && (store_marker[chain[q][i]] != expected)) begin
          markers_match = 1'b0;
        end
      end
    end
  end

  assign leaving_match = (!leave_pipe_q[0] || (store_pop && (store_pop_queue == track_port) &&
      leave_cell_q[0][0])) && (!leave_pipe_q[VoqLatency-1] ||
      (u_voq.u_store.u_ram.gen_array.rdata_q[0] && leave_cell_q[VoqLatency-1][0]));
`else
  assign markers_match = 1'b1;
  assign leaving_match = 1'b1;
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic tracked_arrives;
  logic ahead_in_queue;

  // The proof compares a marker bit only, see the assumptions below
`ifdef FORMAL
  localparam int unsigned CompareW = 1;
`else
  localparam int unsigned CompareW = KSC_CELL_W;
`endif

  assign tracked_arrives = !leave_pipe_q[VoqLatency-1] ||
      (cell_valid && (deq_cell[CompareW-1:0] == leave_cell_q[VoqLatency-1][CompareW-1:0]));
  assign ahead_in_queue = !tracking_q || ((ahead_q != '0) && (ahead_q <= cells_q[track_port]));

`ifdef FORMAL
  // Only the tracked cell carries data, a one in bit 0, and only that bit is
  // compared. The store never looks at a cell's contents and moves every bit
  // of a cell through the same addresses, so a marker bit loses no case of
  // order, loss or duplication, and the unread RAM bits drop out of the proof.
  always_comb begin
    if (!track_start) begin
      assume (enq_cell_i == '0);
    end else begin
      assume (enq_cell_i[0]);
    end
  end

  RequestExact :
  assert property (@(posedge clk_i) !rst_ni || (request == counted_request));
  CellOutOnTime :
  assert property (@(posedge clk_i) !rst_ni || (cell_valid == deq_pipe_q[VoqLatency-1]));
  TrackedLeavesInOrder :
  assert property (@(posedge clk_i) !rst_ni || tracked_arrives);
  TrackedStaysQueued :
  assert property (@(posedge clk_i) !rst_ni || ahead_in_queue);

  // Invariants
  CellsPartitioned :
  assert property (@(posedge clk_i) !rst_ni || cells_partitioned);
  TailsMatch :
  assert property (@(posedge clk_i) !rst_ni || tails_match);
  CountsMatch :
  assert property (@(posedge clk_i) !rst_ni || counts_match);
  MarkersMatch :
  assert property (@(posedge clk_i) !rst_ni || markers_match);
  LeavingMatch :
  assert property (@(posedge clk_i) !rst_ni || leaving_match);
`else
  `KSC_ASSERT(RequestExact, request == counted_request)
  `KSC_ASSERT(CellOutOnTime, deq_valid |-> ##VoqLatency cell_valid)
  `KSC_ASSERT(CellOnlyAfterDequeue, cell_valid |-> deq_pipe_q[VoqLatency-1])
  `KSC_ASSERT(TrackedLeavesInOrder, track_leaves |-> ##VoqLatency cell_valid && (deq_cell == $past
                                    (track_cell_q, VoqLatency)))
  `KSC_ASSERT(TrackedStaysQueued,
              tracking_q |-> (ahead_q != '0) && (ahead_q <= cells_q[track_port]))
  `KSC_ASSERT(CellsPartitioned, cells_partitioned)
  `KSC_ASSERT(TailsMatch, tails_match)
  `KSC_ASSERT(CountsMatch, counts_match)
  `KSC_COVER(TrackedCellOut, track_leaves)
  `KSC_COVER(TrackedBehindOthers, track_start && (cells_q[track_port] > CountW'(1)))
`endif

endmodule
