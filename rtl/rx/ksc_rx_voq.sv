// VOQ store of one input link: one cell queue per port over a shared store.
// Reconstruction reserves a segment's cells before it writes the first one,
// and each enqueue spends one reserved cell, so the enqueue side needs no
// ready. A reservation is taken only if the unreserved free cells cover it and
// the VOQ, counting its cells and open reservations, stays within voq_cap_i.
// The crossbar dequeues by its accepted match and the cell leaves two cycles
// later.
`include "ksc_assert.svh"

module ksc_rx_voq
  import ksc_pkg::*;
#(
    parameter int unsigned NUM_PORTS = KSC_NUM_PORTS,
    parameter int unsigned DEPTH = KSC_VOQ_DEPTH,
    localparam int unsigned PortW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic      [   CountW-1:0]             voq_cap_i,
    input  logic                                  reserve_valid_i,
    input  logic      [    PortW-1:0]             reserve_port_i,
    input  logic      [   CountW-1:0]             reserve_cells_i,
    output logic                                  reserve_ok_o,
    input  logic                                  unreserve_valid_i,
    input  logic      [    PortW-1:0]             unreserve_port_i,
    input  logic      [   CountW-1:0]             unreserve_cells_i,
    input  logic                                  enq_valid_i,
    input  logic      [    PortW-1:0]             enq_port_i,
    input  ksc_cell_t                             enq_cell_i,
    output logic      [NUM_PORTS-1:0]             request_o,
    input  logic                                  deq_valid_i,
    input  logic      [    PortW-1:0]             deq_port_i,
    output logic                                  deq_valid_o,
    output ksc_cell_t                             deq_cell_o,
    output logic      [NUM_PORTS-1:0][CountW-1:0] occupancy_o,
    output logic      [NUM_PORTS-1:0][CountW-1:0] reserved_o,
    output logic      [   CountW-1:0]             unreserved_o
);

  localparam logic [CountW-1:0] FullCount = CountW'(DEPTH);

  logic [NUM_PORTS-1:0] empty;
  logic [NUM_PORTS-1:0] two_or_more;
  logic [CountW-1:0] free_count;

  // Cells and open reservations per VOQ
  logic [NUM_PORTS-1:0][CountW-1:0] reserved_q;
  logic [NUM_PORTS-1:0][CountW-1:0] reserved_d;
  logic [NUM_PORTS-1:0][CountW-1:0] committed_q;
  logic [NUM_PORTS-1:0][CountW-1:0] committed_d;
  logic [CountW-1:0] unreserved_q;
  logic [CountW-1:0] unreserved_d;
  logic [CountW-1:0] granted_cells;
  logic [CountW-1:0] returned_cells;
  logic [CountW:0] committed_after;

  // Admission from registered state
  assign committed_after = {1'b0, committed_q[reserve_port_i]} + {1'b0, reserve_cells_i};
  assign reserve_ok_o = reserve_valid_i && (reserve_cells_i <= unreserved_q) &&
      (committed_after <= {1'b0, voq_cap_i});

  assign granted_cells = reserve_ok_o ? reserve_cells_i : '0;
  assign returned_cells = unreserve_valid_i ? unreserve_cells_i : '0;

  always_comb begin
    unreserved_d = unreserved_q - granted_cells + returned_cells;
    if (deq_valid_i) begin
      unreserved_d = unreserved_d + 1'b1;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_voq
    logic grant_here;
    logic return_here;
    logic enq_here;
    logic deq_here;

    assign grant_here = reserve_ok_o && (reserve_port_i == PortW'(p));
    assign return_here = unreserve_valid_i && (unreserve_port_i == PortW'(p));
    assign enq_here = enq_valid_i && (enq_port_i == PortW'(p));
    assign deq_here = deq_valid_i && (deq_port_i == PortW'(p));

    always_comb begin
      reserved_d[p]  = reserved_q[p];
      committed_d[p] = committed_q[p];
      if (grant_here) begin
        reserved_d[p]  = reserved_d[p] + reserve_cells_i;
        committed_d[p] = committed_d[p] + reserve_cells_i;
      end
      if (return_here) begin
        reserved_d[p]  = reserved_d[p] - unreserve_cells_i;
        committed_d[p] = committed_d[p] - unreserve_cells_i;
      end
      if (enq_here) begin
        reserved_d[p] = reserved_d[p] - 1'b1;
      end
      if (deq_here) begin
        committed_d[p] = committed_d[p] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q   <= '0;
      committed_q  <= '0;
      unreserved_q <= FullCount;
    end else begin
      reserved_q   <= reserved_d;
      committed_q  <= committed_d;
      unreserved_q <= unreserved_d;
    end
  end

  // Cell queues
  ksc_cell_store #(
      .NUM_QUEUES(NUM_PORTS),
      .DEPTH     (DEPTH),
      .DATA_W    (KSC_CELL_W)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enq_valid_i  (enq_valid_i),
      .enq_queue_i  (enq_port_i),
      .enq_data_i   (enq_cell_i),
      .deq_valid_i  (deq_valid_i),
      .deq_queue_i  (deq_port_i),
      .deq_valid_o  (deq_valid_o),
      .deq_data_o   (deq_cell_o),
      .free_valid_i (1'b0),
      .free_queue_i ('0),
      .occupancy_o  (occupancy_o),
      .empty_o      (empty),
      .two_or_more_o(two_or_more),
      .free_count_o (free_count)
  );

  assign request_o = ~empty;
  assign reserved_o = reserved_q;
  assign unreserved_o = unreserved_q;

  // Assertions
`ifndef SYNTHESIS
  function automatic int unsigned total_reserved(input logic [NUM_PORTS-1:0][CountW-1:0] counts);
    int unsigned total;
    total = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      total += int'(counts[p]);
    end
    return total;
  endfunction

  logic [NUM_PORTS-1:0] committed_matches;
  logic [NUM_PORTS-1:0] reservation_covers;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_check
    // Reserved cells stay non-negative after this cycle's changes
    logic grant_here;
    logic return_here;
    logic enq_here;

    assign grant_here = reserve_ok_o && (reserve_port_i == PortW'(p));
    assign return_here = unreserve_valid_i && (unreserve_port_i == PortW'(p));
    assign enq_here = enq_valid_i && (enq_port_i == PortW'(p));
    assign reservation_covers[p] = (int'(reserved_q[p]) + (grant_here ? int'(reserve_cells_i) : 0)
        - (return_here ? int'(unreserve_cells_i) : 0) - (enq_here ? 1 : 0)) >= 0;
    assign committed_matches[p] =
        (int'(committed_q[p]) == int'(occupancy_o[p]) + int'(reserved_q[p]));
  end

  `KSC_ASSERT_KNOWN(ControlKnown, {reserve_valid_i, unreserve_valid_i, enq_valid_i, deq_valid_i})
  `KSC_ASSERT(
      EnqHasReservation,
      enq_valid_i |-> ((reserved_q[enq_port_i] != '0) || (reserve_ok_o && reserve_port_i == enq_port_i)))
  `KSC_ASSERT(ReservationCovers, &reservation_covers)
  `KSC_ASSERT(DeqHasCell, deq_valid_i |-> request_o[deq_port_i])
  `KSC_ASSERT(CommittedIsCellsPlusReserved, &committed_matches)
  `KSC_ASSERT(UnreservedIsFreeLessReserved,
              int'(unreserved_q) == int'(free_count) - total_reserved(reserved_q))
  `KSC_ASSERT(FlagsConsistent, (two_or_more & empty) == '0)
  `KSC_ASSERT(ReserveOkOnlyOnRequest, reserve_ok_o |-> reserve_valid_i)
`endif

endmodule
