// Bounded check of four VOQ stores and the crossbar together: head-of-queue
// wait bound and FIFO order of one tracked cell per run.
// One VOQ (track link, track port) is chosen in the first cycle. At any of
// its enqueues one cell may be tracked: we keep its data and the number of
// dequeues of that VOQ that must happen before it leaves, and check that the
// dequeue which takes it out delivers exactly that data at the right port,
// OutLatency cycles later. Since the choice is free, this covers every cell of
// every VOQ, so no cell is lost, duplicated, reordered or altered.
// Requests, credit returns and the tracked cell come from the ports, and the
// harness only turns them into legal VOQ and credit traffic.
`include "ksc_assert.svh"

module ksc_formal_switch
  import ksc_pkg::*;
#(
    parameter int unsigned N = 4,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned CREDITS = 3,
    localparam int unsigned PortW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1),
    localparam int unsigned CreditW = $clog2(CREDITS + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               init_i,
    // Choice of the tracked VOQ, taken while init_i is set
    input logic      [PortW-1:0]              track_link_i,
    input logic      [PortW-1:0]              track_port_i,
    input logic                               track_pick_i,
    // Link side
    input logic      [    N-1:0]              reserve_req_i,
    input logic      [    N-1:0][  PortW-1:0] reserve_port_i,
    input logic      [    N-1:0][ CountW-1:0] reserve_cells_i,
    input logic      [    N-1:0]              unreserve_req_i,
    input logic      [    N-1:0][  PortW-1:0] unreserve_port_i,
    input logic      [    N-1:0][ CountW-1:0] unreserve_cells_i,
    input logic      [    N-1:0]              enq_req_i,
    input logic      [    N-1:0][  PortW-1:0] enq_port_i,
    input ksc_cell_t [    N-1:0]              enq_cell_i,
    // Port side
    input logic      [    N-1:0][CreditW-1:0] credit_req_i
);

  localparam int unsigned VoqLatency = 2;
  localparam int unsigned OutLatency = VoqLatency + 1;
  localparam logic [CreditW-1:0] FullCredit = CreditW'(CREDITS);

  // ---------------------------------------------------------------------------
  // Legal traffic
  // ---------------------------------------------------------------------------

  logic [N-1:0] reserve_ok;
  logic [N-1:0] unreserve_valid;
  logic [N-1:0][CountW-1:0] unreserve_cells;
  logic [N-1:0] enq_valid;
  logic [N-1:0][N-1:0] request;
  logic [N-1:0] deq_valid;
  logic [N-1:0][PortW-1:0] deq_port;
  logic [N-1:0] cell_valid;
  ksc_cell_t [N-1:0] voq_cell;
  logic [N-1:0][N-1:0][CountW-1:0] occupancy;
  logic [N-1:0][N-1:0][CountW-1:0] reserved;
  logic [N-1:0][CountW-1:0] unreserved;
  logic [N-1:0][CreditW-1:0] credit_return;
  logic [N-1:0] out_valid;
  ksc_cell_t [N-1:0] out_cell;
  logic [N-1:0][PortW-1:0] out_link;

  for (genvar i = 0; i < N; i++) begin : gen_link
    logic enq_covered;
    logic unreserve_clash;
    logic [CountW-1:0] unreserve_room;

    // An enqueue spends a reservation held or granted in this cycle
    assign enq_covered = (reserved[i][enq_port_i[i]] != '0) ||
        (reserve_ok[i] && (reserve_port_i[i] == enq_port_i[i]) && (reserve_cells_i[i] != '0));
    assign enq_valid[i] = enq_req_i[i] && enq_covered;

    // Returned cells never exceed the open reservation, and a VOQ that takes
    // a cell in this cycle returns none
    assign unreserve_clash = enq_valid[i] && (enq_port_i[i] == unreserve_port_i[i]);
    assign unreserve_room = reserved[i][unreserve_port_i[i]];
    assign unreserve_valid[i] = unreserve_req_i[i] && !unreserve_clash && (unreserve_room != '0);
    assign unreserve_cells[i] = (unreserve_cells_i[i] <= unreserve_room) ?
        unreserve_cells_i[i] : unreserve_room;

    ksc_rx_voq #(
        .NUM_PORTS(N),
        .DEPTH    (DEPTH)
    ) u_voq (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .voq_cap_i        (CountW'(DEPTH)),
        .reserve_valid_i  (reserve_req_i[i]),
        .reserve_port_i   (reserve_port_i[i]),
        .reserve_cells_i  (reserve_cells_i[i]),
        .reserve_ok_o     (reserve_ok[i]),
        .unreserve_valid_i(unreserve_valid[i]),
        .unreserve_port_i (unreserve_port_i[i]),
        .unreserve_cells_i(unreserve_cells[i]),
        .enq_valid_i      (enq_valid[i]),
        .enq_port_i       (enq_port_i[i]),
        .enq_cell_i       (enq_cell_i[i]),
        .request_o        (request[i]),
        .deq_valid_i      (deq_valid[i]),
        .deq_port_i       (deq_port[i]),
        .deq_valid_o      (cell_valid[i]),
        .deq_cell_o       (voq_cell[i]),
        .occupancy_o      (occupancy[i]),
        .reserved_o       (reserved[i]),
        .unreserved_o     (unreserved[i])
    );
  end

  ksc_rx_xbar #(
      .NUM_LINKS  (N),
      .NUM_PORTS  (N),
      .CREDITS    (CREDITS),
      .VOQ_LATENCY(VoqLatency)
  ) u_xbar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .request_i      (request),
      .deq_valid_o    (deq_valid),
      .deq_port_o     (deq_port),
      .cell_valid_i   (cell_valid),
      .cell_i         (voq_cell),
      .credit_return_i(credit_return),
      .out_valid_o    (out_valid),
      .out_cell_o     (out_cell),
      .out_link_o     (out_link)
  );

  // ---------------------------------------------------------------------------
  // Port credits as the release store sees them
  // ---------------------------------------------------------------------------

  logic [N-1:0][CreditW-1:0] credit_q;
  logic [N-1:0] taken;

  for (genvar o = 0; o < N; o++) begin : gen_port
    logic [N-1:0] column;
    logic [CreditW:0] credit_room;

    for (genvar i = 0; i < N; i++) begin : gen_column
      assign column[i] = deq_valid[i] && (deq_port[i] == PortW'(o));
    end

    assign taken[o] = |column;

    // The store returns only credit that was taken
    assign credit_room = {1'b0, FullCredit} - {1'b0, credit_q[o]};
    assign credit_return[o] = ({1'b0, credit_req_i[o]} <= credit_room) ? credit_req_i[o] : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[o] <= FullCredit;
      end else begin
        credit_q[o] <= credit_q[o] + credit_return[o] - CreditW'(taken[o]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked VOQ
  // ---------------------------------------------------------------------------

  logic [PortW-1:0] track_link_q;
  logic [PortW-1:0] track_port_q;
  logic [PortW-1:0] track_link;
  logic [PortW-1:0] track_port;

  always_ff @(posedge clk_i) begin
    if (init_i) begin
      track_link_q <= track_link_i;
      track_port_q <= track_port_i;
    end
  end

  assign track_link = init_i ? track_link_i : track_link_q;
  assign track_port = init_i ? track_port_i : track_port_q;

  // Its own cell count, from the enqueues and dequeues alone
  logic track_enq;
  logic track_deq;
  logic [CountW-1:0] cells_q;

  assign track_enq = enq_valid[track_link] && (enq_port_i[track_link] == track_port);
  assign track_deq = deq_valid[track_link] && (deq_port[track_link] == track_port);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_q <= '0;
    end else begin
      cells_q <= cells_q + CountW'(track_enq) - CountW'(track_deq);
    end
  end

  // Tracked cell: dequeues still needed to reach it, counting its own
  logic tracking_q;
  logic [CountW-1:0] ahead_q;
  ksc_cell_t track_cell_q;
  logic track_start;
  logic track_leaves;

  assign track_start  = track_enq && track_pick_i && !tracking_q;
  assign track_leaves = tracking_q && track_deq && (ahead_q == CountW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else if (track_start) begin
      tracking_q <= 1'b1;
      ahead_q <= cells_q - CountW'(track_deq) + 1'b1;
    end else if (track_leaves) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else if (tracking_q && track_deq) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_start) begin
      track_cell_q <= enq_cell_i[track_link];
    end
  end

  // Dequeues of the tracked VOQ on their way to the port
  logic [OutLatency-1:0] deq_pipe_q;
  logic [OutLatency-1:0] leave_pipe_q;
  ksc_cell_t [OutLatency-1:0] leave_cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_pipe_q   <= '0;
      leave_pipe_q <= '0;
    end else begin
      deq_pipe_q   <= {deq_pipe_q[OutLatency-2:0], track_deq};
      leave_pipe_q <= {leave_pipe_q[OutLatency-2:0], track_leaves};
    end
  end

  always_ff @(posedge clk_i) begin
    leave_cell_q <= {leave_cell_q[OutLatency-2:0], track_cell_q};
  end

  // Consecutive cycles the tracked VOQ has held a cell with port credit
  logic waiting;
  logic [PortW:0] waited_q;

  assign waiting = (cells_q != '0) && (credit_q[track_port] != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else if (waiting && !track_deq) begin
      waited_q <= waited_q + 1'b1;
    end else begin
      waited_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic out_here;
  logic out_due;
  logic out_tracked;
  logic deq_legal;
  logic served_in_time;
  logic tracked_arrives;
  logic nothing_spurious;
  logic ahead_in_queue;

  assign out_here = out_valid[track_port] && (out_link[track_port] == track_link);
  assign out_due = leave_pipe_q[OutLatency-1];
  assign out_tracked = out_here && (out_cell[track_port] == leave_cell_q[OutLatency-1]);

  assign deq_legal = !track_deq || (cells_q != '0);
  assign served_in_time = !(waiting && !track_deq && (waited_q >= (PortW + 1)'(N - 1)));
  assign tracked_arrives = !out_due || out_tracked;
  assign nothing_spurious = (out_here == deq_pipe_q[OutLatency-1]);
  assign ahead_in_queue = !tracking_q || ((ahead_q != '0) && (ahead_q <= cells_q));

`ifdef FORMAL
  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (init_i == first_q);
    if (init_i) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Only the tracked cell carries data. The stores and the crossbar never
  // look at a cell's contents, so this loses no case and keeps the solver
  // off the RAM contents.
  for (genvar i = 0; i < N; i++) begin : gen_background
    always_comb begin
      if (!(track_start && (track_link == PortW'(i)))) begin
        assume (enq_cell_i[i] == '0);
      end
    end
  end

  DeqOnlyFromCells :
  assert property (@(posedge clk_i) !rst_ni || deq_legal);
  WaitWithinSlots :
  assert property (@(posedge clk_i) !rst_ni || served_in_time);
  TrackedLeavesInOrder :
  assert property (@(posedge clk_i) !rst_ni || tracked_arrives);
  OutputMatchesDequeue :
  assert property (@(posedge clk_i) !rst_ni || nothing_spurious);
  TrackedStaysQueued :
  assert property (@(posedge clk_i) !rst_ni || ahead_in_queue);
`else
  `KSC_ASSERT(DeqOnlyFromCells, track_deq |-> (cells_q != '0))
  `KSC_ASSERT(WaitWithinSlots, (waiting && (waited_q >= (PortW + 1)'(N - 1))) |-> track_deq)
  `KSC_ASSERT(TrackedLeavesInOrder,
              track_leaves |-> ##OutLatency out_here && (out_cell[track_port] == $past
              (track_cell_q, OutLatency)))
  `KSC_ASSERT(OutputMatchesDequeue, track_deq |-> ##OutLatency out_here)
  `KSC_ASSERT(OutputHasDequeue, out_here |-> $past(track_deq, OutLatency))
  `KSC_ASSERT(TrackedStaysQueued, tracking_q |-> (ahead_q != '0) && (ahead_q <= cells_q))
  `KSC_COVER(TrackedCellOut, track_leaves)
  `KSC_COVER(TrackedBehindOthers, track_start && (cells_q > CountW'(1)))
`endif

endmodule
