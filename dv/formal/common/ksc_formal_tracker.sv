// Tracked cell of one VOQ. At any enqueue into the VOQ one cell may be
// picked: we keep its data and count the dequeues of that VOQ still needed to
// reach it, its own included, and carry the dequeues LATENCY cycles on.
module ksc_formal_tracker
  import ksc_pkg::*;
#(
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned LATENCY = 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enq_i,
    input  logic                    deq_i,
    input  logic                    pick_i,
    input  logic      [COUNT_W-1:0] cells_i,
    input  ksc_cell_t               cell_i,
    // Dequeues to carry along, of this VOQ or of the whole store
    input  logic                    carry_i,
    output logic                    tracking_o,
    output logic      [COUNT_W-1:0] ahead_o,
    output ksc_cell_t               cell_o,
    output logic                    start_o,
    output logic                    leaves_o,
    output logic      [LATENCY-1:0] deq_pipe_o,
    output logic      [LATENCY-1:0] leave_pipe_o,
    output ksc_cell_t [LATENCY-1:0] leave_cell_o
);

  logic tracking_q;
  logic [COUNT_W-1:0] ahead_q;
  ksc_cell_t cell_q;
  logic start;
  logic leaves;

  assign start  = enq_i && pick_i && !tracking_q;
  assign leaves = tracking_q && deq_i && (ahead_q == COUNT_W'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else if (start) begin
      tracking_q <= 1'b1;
      ahead_q <= cells_i - COUNT_W'(deq_i) + 1'b1;
    end else if (leaves) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
    end else if (tracking_q && deq_i) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      cell_q <= cell_i;
    end
  end

  // Dequeues on their way out
  logic [LATENCY-1:0] deq_pipe_q;
  logic [LATENCY-1:0] leave_pipe_q;
  ksc_cell_t [LATENCY-1:0] leave_cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_pipe_q   <= '0;
      leave_pipe_q <= '0;
    end else begin
      deq_pipe_q   <= {deq_pipe_q[LATENCY-2:0], carry_i};
      leave_pipe_q <= {leave_pipe_q[LATENCY-2:0], leaves};
    end
  end

  always_ff @(posedge clk_i) begin
    leave_cell_q <= {leave_cell_q[LATENCY-2:0], cell_q};
  end

  assign tracking_o = tracking_q;
  assign ahead_o = ahead_q;
  assign cell_o = cell_q;
  assign start_o = start;
  assign leaves_o = leaves;
  assign deq_pipe_o = deq_pipe_q;
  assign leave_pipe_o = leave_pipe_q;
  assign leave_cell_o = leave_cell_q;

endmodule
