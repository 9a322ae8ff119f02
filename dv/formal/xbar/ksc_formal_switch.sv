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

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  for (genvar i = 0; i < N; i++) begin : gen_link
    ksc_formal_voq_traffic #(
        .NUM_PORTS(N),
        .DEPTH    (DEPTH)
    ) u_traffic (
        .reserved_i       (reserved[i]),
        .reserve_ok_i     (reserve_ok[i]),
        .reserve_port_i   (reserve_port_i[i]),
        .reserve_cells_i  (reserve_cells_i[i]),
        .enq_req_i        (enq_req_i[i]),
        .enq_port_i       (enq_port_i[i]),
        .unreserve_req_i  (unreserve_req_i[i]),
        .unreserve_port_i (unreserve_port_i[i]),
        .unreserve_cells_i(unreserve_cells_i[i]),
        .enq_valid_o      (enq_valid[i]),
        .unreserve_valid_o(unreserve_valid[i]),
        .unreserve_cells_o(unreserve_cells[i])
    );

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

    for (genvar i = 0; i < N; i++) begin : gen_column
      assign column[i] = deq_valid[i] && (deq_port[i] == PortW'(o));
    end

    assign taken[o] = |column;

    ksc_formal_credit #(
        .CREDITS(CREDITS)
    ) u_credit (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .taken_i        (taken[o]),
        .credit_req_i   (credit_req_i[o]),
        .credit_o       (credit_q[o]),
        .credit_return_o(credit_return[o])
    );
  end

  // ---------------------------------------------------------------------------
  // Tracked VOQ
  // ---------------------------------------------------------------------------

  logic [PortW-1:0] track_link;
  logic [PortW-1:0] track_port;

  ksc_formal_choice #(
      .WIDTH(2 * PortW)
  ) u_track (
      .clk_i  (clk_i),
      .take_i (init_i),
      .value_i({track_link_i, track_port_i}),
      .value_o({track_link, track_port})
  );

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

  // Tracked cell, and the tracked VOQ's dequeues on their way to the port
  logic tracking_q;
  logic [CountW-1:0] ahead_q;
  ksc_cell_t track_cell_q;
  logic track_start;
  logic track_leaves;
  logic [OutLatency-1:0] deq_pipe_q;
  logic [OutLatency-1:0] leave_pipe_q;
  ksc_cell_t [OutLatency-1:0] leave_cell_q;

  ksc_formal_tracker #(
      .COUNT_W(CountW),
      .LATENCY(OutLatency)
  ) u_tracker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enq_i       (track_enq),
      .deq_i       (track_deq),
      .pick_i      (track_pick_i),
      .cells_i     (cells_q),
      .cell_i      (enq_cell_i[track_link]),
      .carry_i     (track_deq),
      .tracking_o  (tracking_q),
      .ahead_o     (ahead_q),
      .cell_o      (track_cell_q),
      .start_o     (track_start),
      .leaves_o    (track_leaves),
      .deq_pipe_o  (deq_pipe_q),
      .leave_pipe_o(leave_pipe_q),
      .leave_cell_o(leave_cell_q)
  );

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
