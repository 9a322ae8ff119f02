// Random traffic through the crossbar, VOQ and switch proof harnesses
`timescale 1ns / 1ps

module tb_formal_switch;

  import ksc_pkg::*;

  parameter int unsigned CYCLES = 40000;

  localparam int unsigned N = 4;
  localparam int unsigned Depth = 4;
  localparam int unsigned Credits = 3;
  localparam int unsigned PortW = $clog2(N);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned CreditW = $clog2(Credits + 1);
  localparam int unsigned MinLeaves = 100;

  logic clk;
  logic rst_n;
  logic init;

  // Stimulus shared by the three harnesses
  logic [PortW-1:0] track_link;
  logic [PortW-1:0] track_port;
  logic track_pick;
  logic [N-1:0] reserve_req;
  logic [N-1:0][PortW-1:0] reserve_port;
  logic [N-1:0][CountW-1:0] reserve_cells;
  logic [N-1:0] unreserve_req;
  logic [N-1:0][PortW-1:0] unreserve_port;
  logic [N-1:0][CountW-1:0] unreserve_cells;
  logic [N-1:0] enq_req;
  logic [N-1:0][PortW-1:0] enq_port;
  ksc_cell_t [N-1:0] enq_cell;
  logic [N-1:0][CreditW-1:0] credit_req;
  logic [N-1:0][N-1:0] request;
  ksc_cell_t [N-1:0] voq_cell;
  logic deq_req;
  logic [PortW-1:0] deq_port;

  ksc_formal_switch #(
      .N      (N),
      .DEPTH  (Depth),
      .CREDITS(Credits)
  ) u_switch (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_i           (init),
      .track_link_i     (track_link),
      .track_port_i     (track_port),
      .track_pick_i     (track_pick),
      .reserve_req_i    (reserve_req),
      .reserve_port_i   (reserve_port),
      .reserve_cells_i  (reserve_cells),
      .unreserve_req_i  (unreserve_req),
      .unreserve_port_i (unreserve_port),
      .unreserve_cells_i(unreserve_cells),
      .enq_req_i        (enq_req),
      .enq_port_i       (enq_port),
      .enq_cell_i       (enq_cell),
      .credit_req_i     (credit_req)
  );

  ksc_formal_xbar #(
      .N      (N),
      .CREDITS(Credits)
  ) u_xbar (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_i      (init),
      .track_port_i(track_port),
      .request_i   (request),
      .cell_i      (voq_cell),
      .credit_req_i(credit_req)
  );

  ksc_formal_voq #(
      .NUM_PORTS(N),
      .DEPTH    (Depth)
  ) u_voq (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_i           (init),
      .track_port_i     (track_port),
      .track_pick_i     (track_pick),
      .reserve_req_i    (reserve_req[0]),
      .reserve_port_i   (reserve_port[0]),
      .reserve_cells_i  (reserve_cells[0]),
      .unreserve_req_i  (unreserve_req[0]),
      .unreserve_port_i (unreserve_port[0]),
      .unreserve_cells_i(unreserve_cells[0]),
      .enq_req_i        (enq_req[0]),
      .enq_port_i       (enq_port[0]),
      .enq_cell_i       (enq_cell[0]),
      .deq_req_i        (deq_req),
      .deq_port_i       (deq_port)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Load phases: light, heavy and starved of credit
  int unsigned phase;
  int unsigned enq_percent;
  int unsigned credit_percent;

  always_comb begin
    unique case (phase)
      0: begin
        enq_percent = 20;
        credit_percent = 60;
      end
      1: begin
        enq_percent = 80;
        credit_percent = 40;
      end
      default: begin
        enq_percent = 60;
        credit_percent = 5;
      end
    endcase
  end

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic drive();
    track_pick <= chance(30);
    deq_req <= chance(50);
    deq_port <= PortW'($urandom);
    for (int i = 0; i < N; i++) begin
      reserve_req[i] <= chance(40);
      reserve_port[i] <= PortW'($urandom);
      reserve_cells[i] <= CountW'($urandom_range(3));
      unreserve_req[i] <= chance(5);
      unreserve_port[i] <= PortW'($urandom);
      unreserve_cells[i] <= CountW'($urandom_range(2));
      enq_req[i] <= chance(enq_percent);
      enq_port[i] <= PortW'($urandom);
      enq_cell[i] <= {$urandom, $urandom, $urandom};
      voq_cell[i] <= {$urandom, $urandom, $urandom};
      credit_req[i] <= chance(credit_percent) ? CreditW'($urandom_range(Credits)) : '0;
      for (int o = 0; o < N; o++) begin
        request[i][o] <= chance(enq_percent);
      end
    end
  endtask

  int unsigned switch_leaves;
  int unsigned voq_leaves;
  int unsigned routes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_leaves <= 0;
      voq_leaves <= 0;
      routes <= 0;
    end else begin
      switch_leaves <= switch_leaves + 32'(u_switch.track_leaves);
      voq_leaves <= voq_leaves + 32'(u_voq.track_leaves);
      routes <= routes + 32'(u_xbar.route_now);
    end
  end

  initial begin
    int unsigned errors;
    tb_ksc_common_pkg::tb_seed_process(0);
    errors = 0;
    phase = 0;
    rst_n = 1'b0;
    init = 1'b1;
    track_link = PortW'($urandom);
    track_port = PortW'($urandom);
    drive();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    init  <= 1'b0;
    for (int unsigned c = 0; c < CYCLES; c++) begin
      phase = (c / 2000) % 3;
      drive();
      @(posedge clk);
    end
    $display("tracked cells out: switch %0d, VOQ %0d; routes to port %0d: %0d", switch_leaves,
             voq_leaves, track_port, routes);
    if (switch_leaves < MinLeaves || voq_leaves < MinLeaves || routes < MinLeaves) begin
      $error("too few tracked cells or routes to cover the properties");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
