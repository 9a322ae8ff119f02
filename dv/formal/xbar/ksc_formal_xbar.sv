// Proof harness of the crossbar alone: wait bound, credits and cell routes.
// Requests and cell contents are free, so the proof holds for any VOQ
// behaviour. The harness keeps its own credit count per port, as the release
// store would, and hands back only credit that was taken. One port is chosen
// in the first cycle, and every match to it must reach it exactly OutLatency
// cycles later with the link and the cell that the VOQ store presented.
`include "ksc_assert.svh"

module ksc_formal_xbar
  import ksc_pkg::*;
#(
    parameter int unsigned N = 4,
    parameter int unsigned CREDITS = 3,
    localparam int unsigned PortW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned CreditW = $clog2(CREDITS + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               init_i,
    input logic      [PortW-1:0]              track_port_i,
    input logic      [    N-1:0][      N-1:0] request_i,
    input ksc_cell_t [    N-1:0]              cell_i,
    input logic      [    N-1:0][CreditW-1:0] credit_req_i
);

  localparam int unsigned VoqLatency = 2;
  localparam int unsigned OutLatency = VoqLatency + 1;

  ksc_formal_reset u_reset (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_i),
      .first_o()
  );

  logic [N-1:0] deq_valid;
  logic [N-1:0][PortW-1:0] deq_port;
  logic [N-1:0][CreditW-1:0] credit_return;
  logic [N-1:0] out_valid;
  ksc_cell_t [N-1:0] out_cell;
  logic [N-1:0][PortW-1:0] out_link;

  // Cells leave the VOQ stores VoqLatency cycles after their dequeue
  logic [VoqLatency-1:0][N-1:0] cell_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_pipe_q <= '0;
    end else begin
      cell_pipe_q <= {cell_pipe_q[VoqLatency-2:0], deq_valid};
    end
  end

  ksc_rx_xbar #(
      .NUM_LINKS  (N),
      .NUM_PORTS  (N),
      .CREDITS    (CREDITS),
      .VOQ_LATENCY(VoqLatency)
  ) u_xbar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .request_i      (request_i),
      .deq_valid_o    (deq_valid),
      .deq_port_o     (deq_port),
      .cell_valid_i   (cell_pipe_q[VoqLatency-1]),
      .cell_i         (cell_i),
      .credit_return_i(credit_return),
      .out_valid_o    (out_valid),
      .out_cell_o     (out_cell),
      .out_link_o     (out_link)
  );

  // ---------------------------------------------------------------------------
  // Matches, credits and waits
  // ---------------------------------------------------------------------------

  logic [N-1:0][N-1:0] match;
  logic [N-1:0][CreditW-1:0] credit_q;
  logic [N-1:0] one_per_port;
  logic [N-1:0] credit_kept;
  logic [N-1:0] request_kept;
  logic [N-1:0][N-1:0] served_late;

  for (genvar i = 0; i < N; i++) begin : gen_match
    for (genvar o = 0; o < N; o++) begin : gen_port
      assign match[i][o] = deq_valid[i] && (deq_port[i] == PortW'(o));
    end
    assign request_kept[i] = !deq_valid[i] || request_i[i][deq_port[i]];
  end

  for (genvar o = 0; o < N; o++) begin : gen_credit
    logic [N-1:0] column;

    for (genvar i = 0; i < N; i++) begin : gen_column
      assign column[i] = match[i][o];
    end

    assign one_per_port[o] = ((column & (column - 1'b1)) == '0);
    assign credit_kept[o]  = !(|column) || (credit_q[o] != '0);

    ksc_formal_credit #(
        .CREDITS(CREDITS)
    ) u_credit (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .taken_i        (|column),
        .credit_req_i   (credit_req_i[o]),
        .credit_o       (credit_q[o]),
        .credit_return_o(credit_return[o])
    );

    // Consecutive cycles each pair has waited with credit
    for (genvar i = 0; i < N; i++) begin : gen_wait
      logic waiting;
      logic [PortW:0] waited_q;

      assign waiting = request_i[i][o] && (credit_q[o] != '0);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          waited_q <= '0;
        end else if (waiting && !match[i][o]) begin
          waited_q <= waited_q + 1'b1;
        end else begin
          waited_q <= '0;
        end
      end

      assign served_late[i][o] = waiting && !match[i][o] && (waited_q >= (PortW + 1)'(N - 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Routes to the tracked port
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

  logic route_now;
  logic [PortW-1:0] route_link;
  logic [OutLatency-1:0] route_valid_q;
  logic [OutLatency-1:0][PortW-1:0] route_link_q;
  ksc_cell_t route_cell_q;

  always_comb begin
    route_now  = 1'b0;
    route_link = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (match[i][track_port]) begin
        route_now  = 1'b1;
        route_link = PortW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_valid_q <= '0;
      route_link_q  <= '0;
    end else begin
      route_valid_q <= {route_valid_q[OutLatency-2:0], route_now};
      route_link_q  <= {route_link_q[OutLatency-2:0], route_link};
    end
  end

  // The cell the store presents one cycle before the output
  always_ff @(posedge clk_i) begin
    route_cell_q <= cell_i[route_link_q[OutLatency-2]];
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic route_valid_ok;
  logic route_data_ok;

  assign route_valid_ok = (out_valid[track_port] == route_valid_q[OutLatency-1]);
  assign route_data_ok = !route_valid_q[OutLatency-1] ||
      ((out_link[track_port] == route_link_q[OutLatency-1]) &&
       (out_cell[track_port] == route_cell_q));

`ifdef FORMAL
  WaitWithinSlots :
  assert property (@(posedge clk_i) !rst_ni || (served_late == '0));
  OneMatchPerPort :
  assert property (@(posedge clk_i) !rst_ni || (&one_per_port));
  MatchHasRequest :
  assert property (@(posedge clk_i) !rst_ni || (&request_kept));
  MatchHasCredit :
  assert property (@(posedge clk_i) !rst_ni || (&credit_kept));
  RouteOnTime :
  assert property (@(posedge clk_i) !rst_ni || route_valid_ok);
  RouteCarriesCell :
  assert property (@(posedge clk_i) !rst_ni || route_data_ok);
`else
  `KSC_ASSERT(WaitWithinSlots, served_late == '0)
  `KSC_ASSERT(OneMatchPerPort, &one_per_port)
  `KSC_ASSERT(MatchHasRequest, &request_kept)
  `KSC_ASSERT(MatchHasCredit, &credit_kept)
  `KSC_ASSERT(RouteOnTime, route_now |-> ##OutLatency out_valid[track_port])
  `KSC_ASSERT(RouteOnlyAfterMatch, out_valid[track_port] |-> route_valid_q[OutLatency-1])
  `KSC_ASSERT(RouteCarriesCell, route_now |-> ##OutLatency(out_link[track_port] == $past
                                (route_link, OutLatency)) && (out_cell[track_port] == route_cell_q))
`endif

endmodule
