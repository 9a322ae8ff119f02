// A free choice of a proof harness, taken in its first cycle and then held
module ksc_formal_choice #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk_i,
    input  logic             take_i,
    input  logic [WIDTH-1:0] value_i,
    output logic [WIDTH-1:0] value_o
);

  logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      value_q <= value_i;
    end
  end

  assign value_o = take_i ? value_i : value_q;

endmodule
