// First cycle of a proof harness, with reset in that cycle only
module ksc_formal_reset (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic init_i,
    output logic first_o
);

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (init_i == first_q);
    if (init_i) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  assign first_o = first_q;
`else
  // The testbench raises init_i in its own reset cycles
  assign first_o = init_i;

  logic unused;

  assign unused = ^{clk_i, rst_ni};
`endif

endmodule
