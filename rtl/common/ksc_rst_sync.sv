// Reset synchronizer: asynchronous assertion, synchronous release
`include "ksc_assert.svh"

module ksc_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  if (STAGES < 2) begin : gen_stages_check
    $error("ksc_rst_sync needs at least two stages");
  end

  // Output follows the input low at once and never rises while it is low
  `KSC_ASSERT_CLK(RstLowWithInput, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `KSC_ASSERT_KNOWN_CLK(RstOutKnown, rst_no, clk_i, rst_ni)

endmodule
