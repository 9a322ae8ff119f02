// Credit of one release port as the release store sees it. The store hands
// back only credit that was taken, so a larger request returns nothing.
module ksc_formal_credit #(
    parameter  int unsigned CREDITS = 3,
    localparam int unsigned CreditW = $clog2(CREDITS + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               taken_i,
    input  logic [CreditW-1:0] credit_req_i,
    output logic [CreditW-1:0] credit_o,
    output logic [CreditW-1:0] credit_return_o
);

  localparam logic [CreditW-1:0] FullCredit = CreditW'(CREDITS);

  logic [CreditW-1:0] credit_q;
  logic [  CreditW:0] credit_room;

  assign credit_room = {1'b0, FullCredit} - {1'b0, credit_q};
  assign credit_return_o = ({1'b0, credit_req_i} <= credit_room) ? credit_req_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= FullCredit;
    end else begin
      credit_q <= credit_q + credit_return_o - CreditW'(taken_i);
    end
  end

  assign credit_o = credit_q;

endmodule
