// List frees and stall drops of the release scheduler, one list per cycle. A
// free is kept only while its list still holds cells, and a drop until it
// goes. The list is picked a cycle before it goes to the store, so the search
// over the lists ends in a register.
`include "ksc_assert.svh"

module ksc_rx_release_free
  import ksc_rx_release_pkg::*;
#(
    localparam int unsigned Lists = KSC_RELEASE_LISTS,
    localparam int unsigned ListW = KSC_RELEASE_LIST_W
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Lists-1:0] free_set_i,
    input  logic [Lists-1:0] drop_set_i,
    input  logic [Lists-1:0] list_empty_i,
    input  logic             port_drop_i,
    input  logic             deq_valid_i,
    input  logic [ListW-1:0] deq_list_i,
    output logic [Lists-1:0] free_pending_o,
    output logic [Lists-1:0] drop_pending_o,
    output logic             free_valid_o,
    output logic [ListW-1:0] free_list_o,
    output logic             stall_drop_o
);

  logic [Lists-1:0] free_pending_q;
  logic [Lists-1:0] drop_pending_q;
  logic [Lists-1:0] candidates;
  logic pick_found;
  logic [ListW-1:0] pick;
  logic offer_valid_q;
  logic [ListW-1:0] offer_q;
  logic [Lists-1:0] offer_mask;
  logic offer_is_drop;
  logic offer_due;
  logic pick_go;
  logic [Lists-1:0] pick_mask;

  // The list on offer is left out of the next search and goes again later if
  // it could not go now.
  assign offer_mask = offer_valid_q ? (Lists'(1) << offer_q) : '0;
  assign candidates = (drop_pending_q | (free_pending_q & ~list_empty_i)) & ~offer_mask;

  always_comb begin
    pick_found = 1'b0;
    pick = '0;
    for (int unsigned l = 0; l < Lists; l++) begin
      if (candidates[l] && !pick_found) begin
        pick_found = 1'b1;
        pick = ListW'(l);
      end
    end
  end

  assign offer_is_drop = drop_pending_q[offer_q];
  assign offer_due = offer_is_drop || (free_pending_q[offer_q] && !list_empty_i[offer_q]);
  assign pick_go = offer_valid_q && offer_due && !(offer_is_drop && port_drop_i) &&
      !(deq_valid_i && (deq_list_i == offer_q));
  assign pick_mask = pick_go ? (Lists'(1) << offer_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_pending_q <= '0;
      drop_pending_q <= '0;
      offer_valid_q <= 1'b0;
      offer_q <= '0;
    end else begin
      free_pending_q <= ((free_pending_q & ~list_empty_i) & ~pick_mask) | free_set_i;
      drop_pending_q <= (drop_pending_q & ~pick_mask) | drop_set_i;
      offer_valid_q <= pick_found;
      offer_q <= pick;
    end
  end

  assign free_pending_o = free_pending_q;
  assign drop_pending_o = drop_pending_q;
  assign free_valid_o = pick_go;
  assign free_list_o = offer_q;
  assign stall_drop_o = pick_go && offer_is_drop;

endmodule
