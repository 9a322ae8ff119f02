// Legal traffic into one VOQ store, made from free requests
module ksc_formal_voq_traffic #(
    parameter  int unsigned NUM_PORTS = 4,
    parameter  int unsigned DEPTH     = 4,
    localparam int unsigned PortW     = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CountW    = $clog2(DEPTH + 1)
) (
    input  logic [NUM_PORTS-1:0][CountW-1:0] reserved_i,
    input  logic                             reserve_ok_i,
    input  logic [    PortW-1:0]             reserve_port_i,
    input  logic [   CountW-1:0]             reserve_cells_i,
    input  logic                             enq_req_i,
    input  logic [    PortW-1:0]             enq_port_i,
    input  logic                             unreserve_req_i,
    input  logic [    PortW-1:0]             unreserve_port_i,
    input  logic [   CountW-1:0]             unreserve_cells_i,
    output logic                             enq_valid_o,
    output logic                             unreserve_valid_o,
    output logic [   CountW-1:0]             unreserve_cells_o
);

  logic enq_covered;
  logic unreserve_clash;
  logic [CountW-1:0] unreserve_room;

  // An enqueue spends a reservation held or granted in this cycle
  assign enq_covered = (reserved_i[enq_port_i] != '0) ||
      (reserve_ok_i && (reserve_port_i == enq_port_i) && (reserve_cells_i != '0));
  assign enq_valid_o = enq_req_i && enq_covered;

  // Returned cells never exceed the open reservation, and a VOQ that takes
  // a cell in this cycle returns none
  assign unreserve_clash = enq_valid_o && (enq_port_i == unreserve_port_i);
  assign unreserve_room = reserved_i[unreserve_port_i];
  assign unreserve_valid_o = unreserve_req_i && !unreserve_clash && (unreserve_room != '0);
  assign unreserve_cells_o = (unreserve_cells_i <= unreserve_room) ? unreserve_cells_i :
      unreserve_room;

endmodule
