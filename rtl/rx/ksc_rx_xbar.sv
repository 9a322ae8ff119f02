// SBRG crossbar: scheduler, port credits and the cell switch.
// In slot t = cycle mod N output o prefers input (o - t) mod N, and an input
// whose preferred VOQ holds a cell asks only that output, which grants it
// whenever it has credit, so every waiting pair with credit is served within
// N cycles. Other outputs grant the oldest requester of an age matrix, and an
// input takes those grants round robin. Matched cells leave the VOQ stores
// VOQ_LATENCY cycles after the match and reach the outputs one cycle later.
`include "ksc_assert.svh"

module ksc_rx_xbar
  import ksc_pkg::*;
#(
    parameter int unsigned NUM_LINKS = KSC_NUM_LINKS,
    parameter int unsigned NUM_PORTS = KSC_NUM_PORTS,
    parameter int unsigned CREDITS = KSC_RELEASE_DEPTH,
    parameter int unsigned VOQ_LATENCY = 2,
    localparam int unsigned LinkW = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1,
    localparam int unsigned PortW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CreditW = $clog2(CREDITS + 1)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic      [NUM_LINKS-1:0][NUM_PORTS-1:0] request_i,
    output logic      [NUM_LINKS-1:0]                deq_valid_o,
    output logic      [NUM_LINKS-1:0][    PortW-1:0] deq_port_o,
    input  logic      [NUM_LINKS-1:0]                cell_valid_i,
    input  ksc_cell_t [NUM_LINKS-1:0]                cell_i,
    input  logic      [NUM_PORTS-1:0][  CreditW-1:0] credit_return_i,
    output logic      [NUM_PORTS-1:0]                out_valid_o,
    output ksc_cell_t [NUM_PORTS-1:0]                out_cell_o,
    output logic      [NUM_PORTS-1:0][    LinkW-1:0] out_link_o
);

  localparam int unsigned N = NUM_LINKS;
  localparam int unsigned NumPairs = (N > 1) ? N * (N - 1) / 2 : 1;
  localparam logic [CreditW-1:0] FullCredit = CreditW'(CREDITS);
  localparam logic [LinkW-1:0] LastSlot = LinkW'(N - 1);

  // Position of the pair (a, b), a < b, in the upper triangle of an age matrix
  function automatic int unsigned pair_index(int unsigned a, int unsigned b);
    return a * N - (a * (a + 1)) / 2 + (b - a - 1);
  endfunction

  // Slot counter
  logic [LinkW-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (slot_q == LastSlot) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // Preferred pairs of this slot
  logic [N-1:0][NUM_PORTS-1:0] preferred;

  for (genvar i = 0; i < N; i++) begin : gen_pref_link
    for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_pref_port
      assign preferred[i][o] = (slot_q == LinkW'((o + N - i) % N));
    end
  end

  // Port credits
  logic [NUM_PORTS-1:0][CreditW-1:0] credit_q;
  logic [NUM_PORTS-1:0] credit_ok;
  logic [NUM_PORTS-1:0] taken;
  logic [NUM_PORTS-1:0] credit_was_zero_q;
  logic [NUM_PORTS-1:0] credit_was_one_q;
  logic [NUM_PORTS-1:0] taken_q;
  logic [NUM_PORTS-1:0] returned_q;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_credit
    logic [CreditW-1:0] credit_d;

    always_comb begin
      credit_d = credit_q[o] + credit_return_i[o];
      if (taken[o]) begin
        credit_d = credit_d - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[o] <= FullCredit;
        credit_was_zero_q[o] <= 1'b0;
        credit_was_one_q[o] <= (CREDITS == 1);
        taken_q[o] <= 1'b0;
        returned_q[o] <= 1'b0;
      end else begin
        credit_q[o] <= credit_d;
        credit_was_zero_q[o] <= (credit_q[o] == CreditW'(0));
        credit_was_one_q[o] <= (credit_q[o] == CreditW'(1));
        taken_q[o] <= taken[o];
        returned_q[o] <= (credit_return_i[o] != CreditW'(0));
      end
    end

    // Non-zero credit from registers only, like the VOQ flags
    assign credit_ok[o] = returned_q[o] ||
        (!credit_was_zero_q[o] && !credit_was_one_q[o]) ||
        (credit_was_one_q[o] && !taken_q[o]);
  end

  // Requests
  logic [N-1:0][NUM_PORTS-1:0] request;
  logic [N-1:0] preferred_waiting;

  for (genvar i = 0; i < N; i++) begin : gen_request
    assign preferred_waiting[i] = |(request_i[i] & preferred[i]);
    assign request[i] = preferred_waiting[i] ? (request_i[i] & preferred[i]) : request_i[i];
  end

  // Grants
  logic [NUM_PORTS-1:0][NumPairs-1:0] age_q;
  logic [N-1:0][NUM_PORTS-1:0] grant;
  logic [N-1:0][NUM_PORTS-1:0] arrive;
  logic [N-1:0][NUM_PORTS-1:0] request_seen_q;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_grant
    logic preferred_asks;
    logic [N-1:0] asks;
    logic [N-1:0] asks_preferred;
    logic [N-1:0] oldest;

    for (genvar i = 0; i < N; i++) begin : gen_asks
      assign asks[i] = request[i][o];
      assign asks_preferred[i] = request[i][o] && preferred[i][o];
    end

    assign preferred_asks = |asks_preferred;

    for (genvar i = 0; i < N; i++) begin : gen_oldest
      logic [N-1:0] beats;

      for (genvar j = 0; j < N; j++) begin : gen_beats
        if (j == i) begin : gen_self
          assign beats[j] = 1'b1;
        end else if (i < j) begin : gen_before
          assign beats[j] = !asks[j] || age_q[o][pair_index(i, j)];
        end else begin : gen_after
          assign beats[j] = !asks[j] || !age_q[o][pair_index(j, i)];
        end
      end

      assign oldest[i]   = asks[i] && (&beats);
      assign grant[i][o] = credit_ok[o] && (preferred_asks ? asks_preferred[i] : oldest[i]);
    end

    // Age matrix: a bit set means the lower input is the older one
    for (genvar a = 0; a < N; a++) begin : gen_age_row
      for (genvar b = a + 1; b < N; b++) begin : gen_age_column
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            age_q[o][pair_index(a, b)] <= 1'b1;
          end else if (arrive[a][o] || arrive[b][o]) begin
            age_q[o][pair_index(a, b)] <= arrive[b][o] || !arrive[a][o];
          end
        end
      end
    end
  end

  if (N == 1) begin : gen_no_pairs
    assign age_q = '0;
  end

  // Accepts
  logic [N-1:0][NUM_PORTS-1:0] match;
  logic [N-1:0][NUM_PORTS-1:0] rotate_q;

  for (genvar i = 0; i < N; i++) begin : gen_accept
    logic [NUM_PORTS-1:0] granted;
    logic [NUM_PORTS-1:0] ahead;
    logic [NUM_PORTS-1:0] candidates;
    logic [NUM_PORTS-1:0] first;
    logic [NUM_PORTS-1:0] rotate_d;

    assign granted = grant[i];
    assign ahead = granted & rotate_q[i];
    assign candidates = (ahead != '0) ? ahead : granted;
    assign first = candidates & (~candidates + 1'b1);
    assign match[i] = ((granted & preferred[i]) != '0) ? (granted & preferred[i]) : first;

    // Round robin restarts one place after the accepted output
    assign rotate_d[0] = 1'b0;

    for (genvar o = 1; o < NUM_PORTS; o++) begin : gen_rotate
      assign rotate_d[o] = rotate_d[o-1] || match[i][o-1];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rotate_q[i] <= '1;
      end else if (granted != '0) begin
        rotate_q[i] <= rotate_d;
      end
    end

    assign deq_valid_o[i] = (match[i] != '0);

    always_comb begin
      deq_port_o[i] = '0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (match[i][o]) begin
          deq_port_o[i] = deq_port_o[i] | PortW'(o);
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_taken
    always_comb begin
      taken[o] = 1'b0;
      for (int unsigned i = 0; i < N; i++) begin
        taken[o] = taken[o] || match[i][o];
      end
    end
  end

  // A VOQ joins the back of its output's age order when it turns non-empty
  // and again each time it is served.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_seen_q <= '0;
    end else begin
      request_seen_q <= request_i;
    end
  end

  assign arrive = match | (request_i & ~request_seen_q);

  // Routes wait for the cells to leave the VOQ stores
  logic [VOQ_LATENCY-1:0][NUM_PORTS-1:0] route_valid_q;
  logic [VOQ_LATENCY-1:0][NUM_PORTS-1:0][LinkW-1:0] route_link_q;
  logic [NUM_PORTS-1:0][LinkW-1:0] match_link;

  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_match_link
    always_comb begin
      match_link[o] = '0;
      for (int unsigned i = 0; i < N; i++) begin
        if (match[i][o]) begin
          match_link[o] = match_link[o] | LinkW'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_valid_q <= '0;
      route_link_q  <= '0;
    end else begin
      route_valid_q[0] <= taken;
      route_link_q[0]  <= match_link;
      for (int unsigned k = 1; k < VOQ_LATENCY; k++) begin
        route_valid_q[k] <= route_valid_q[k-1];
        route_link_q[k]  <= route_link_q[k-1];
      end
    end
  end

  // Switch
  logic [NUM_PORTS-1:0] out_valid_q;
  ksc_cell_t [NUM_PORTS-1:0] out_cell_q;
  logic [NUM_PORTS-1:0][LinkW-1:0] out_link_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
      out_link_q  <= '0;
    end else begin
      out_valid_q <= route_valid_q[VOQ_LATENCY-1];
      out_link_q  <= route_link_q[VOQ_LATENCY-1];
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_switch
    always_ff @(posedge clk_i) begin
      if (route_valid_q[VOQ_LATENCY-1][o]) begin
        out_cell_q[o] <= cell_i[route_link_q[VOQ_LATENCY-1][o]];
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_cell_o  = out_cell_q;
  assign out_link_o  = out_link_q;

  // Assertions
`ifndef SYNTHESIS
  logic [N-1:0][NUM_PORTS-1:0] served_late;
  logic [N-1:0] cell_expected;
  logic [N-1:0] input_once;
  logic [NUM_PORTS-1:0] output_once;
  logic [NUM_PORTS-1:0] credit_exact;

  for (genvar i = 0; i < N; i++) begin : gen_input_check
    assign input_once[i] = $onehot0(match[i]);

    always_comb begin
      cell_expected[i] = 1'b0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        cell_expected[i] = cell_expected[i] ||
            (route_valid_q[VOQ_LATENCY-1][o] && (route_link_q[VOQ_LATENCY-1][o] == LinkW'(i)));
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_output_check
    logic [N-1:0] column;

    for (genvar i = 0; i < N; i++) begin : gen_column
      assign column[i] = match[i][o];
    end

    assign output_once[o]  = $onehot0(column);
    assign credit_exact[o] = credit_ok[o] == (credit_q[o] != CreditW'(0));
  end

  // Bound: a VOQ that holds a cell while its port has credit is served
  // within N cycles
  logic [N-1:0][NUM_PORTS-1:0][LinkW:0] waited_q;

  for (genvar i = 0; i < N; i++) begin : gen_wait_link
    for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_wait_port
      logic waiting;

      assign waiting = request_i[i][o] && credit_ok[o];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          waited_q[i][o] <= '0;
        end else if (waiting && !match[i][o]) begin
          waited_q[i][o] <= waited_q[i][o] + 1'b1;
        end else begin
          waited_q[i][o] <= '0;
        end
      end

      assign served_late[i][o] = waiting && !match[i][o] && (waited_q[i][o] >= (LinkW + 1)'(N - 1));

      `KSC_ASSERT(PreferredPairServed,
                  (request_i[i][o] && credit_ok[o] && preferred[i][o]) |-> match[i][o])
    end
  end

  `KSC_ASSERT(SquareSwitch, NUM_LINKS == NUM_PORTS)
  `KSC_ASSERT(InputMatchedOnce, &input_once)
  `KSC_ASSERT(OutputMatchedOnce, &output_once)
  `KSC_ASSERT(MatchHasRequest, (match & ~request_i) == '0)
  `KSC_ASSERT(MatchHasCredit, (taken & ~credit_ok) == '0)
  `KSC_ASSERT(CreditFlagExact, &credit_exact)
  `KSC_ASSERT(WaitWithinBound, served_late == '0)
  `KSC_ASSERT(CellsArriveOnTime, cell_valid_i == cell_expected)
  `KSC_ASSERT_KNOWN(RequestsKnown, request_i)
  for (genvar o = 0; o < NUM_PORTS; o++) begin : gen_credit_check
    `KSC_ASSERT(CreditWithinStore,
                {1'b0, credit_q[o]} + {1'b0, credit_return_i[o]} <= {1'b0, FullCredit})
  end
  `KSC_ASSERT_KNOWN(CreditReturnKnown, credit_return_i)
`endif

endmodule
