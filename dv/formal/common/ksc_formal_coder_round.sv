// One round of DIST_CODE, sent into the defect coder once after reset
module ksc_formal_coder_round
  import ksc_pkg::*;
#(
    parameter logic [KSC_DIST_W-1:0] DIST_CODE = 4'd1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic            [KSC_WORD_W-1:0] events_i,
    input  ksc_comp_mode_e                   comp_mode_i,
    output logic                             seg_valid_o,
    input  logic                             seg_ready_i,
    output ksc_tx_payload_t                  seg_o
);

  logic sent_q;
  logic evt_valid;
  logic evt_ready;
  ksc_event_beat_t evt;

  always_comb begin
    evt = '0;
    evt.events = events_i;
    evt.distance = DIST_CODE;
    evt.comp_mode = comp_mode_i;
    evt.first = 1'b1;
    evt.last = 1'b1;
    evt.has_events = 1'b1;
    evt.status = ROUND_OK;
  end

  assign evt_valid = !sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
    end else if (evt_valid && evt_ready) begin
      sent_q <= 1'b1;
    end
  end

  ksc_tx_coder u_coder (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .evt_valid_i     (evt_valid),
      .evt_ready_o     (evt_ready),
      .evt_i           (evt),
      .pair_allowed_i  ('0),
      .decision_valid_o(),
      .decision_o      (),
      .seg_valid_o     (seg_valid_o),
      .seg_ready_i     (seg_ready_i),
      .seg_o           (seg_o)
  );

endmodule
