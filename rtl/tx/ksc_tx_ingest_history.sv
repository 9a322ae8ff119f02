// History RAMs and event stage of the ingest. The measurement history is read
// and rewritten at the beat's address in the decision cycle, so it returns the
// previous round's results, and the event stage XORs them into the events. The
// event history is read at the same address in the same cycle and returns the
// previous round's events, but it can only be written a cycle later, once the
// new events exist. A read that meets that write at the same address gets the
// written word through a bypass.
`include "ksc_assert.svh"

module ksc_tx_ingest_history
  import ksc_pkg::*;
#(
    localparam int unsigned HistAddrWidth = $clog2(KSC_HISTORY_DEPTH)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Decision stage
    input  logic                                close_valid_i,
    input  ksc_event_beat_t                     close_word_i,
    input  logic                                word_valid_i,
    input  ksc_event_beat_t                     word_meta_i,
    input  logic            [   KSC_WORD_W-1:0] word_data_i,
    input  logic                                word_zero_i,
    input  logic                                word_mask_i,
    input  logic            [              6:0] word_mask_bits_i,
    input  logic            [HistAddrWidth-1:0] addr_i,
    // Event stage
    output logic                                close_valid_o,
    output ksc_event_beat_t                     close_word_o,
    output logic                                word_valid_o,
    output ksc_event_beat_t                     word_o
);

  // Measurement history
  logic [KSC_WORD_W-1:0] hist_rdata;

  ksc_ram_1r1w #(
      .DEPTH(KSC_HISTORY_DEPTH),
      .WIDTH(KSC_WORD_W)
  ) u_history (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (word_valid_i),
      .waddr_i(addr_i),
      .wdata_i(word_data_i),
      .re_i   (word_valid_i),
      .raddr_i(addr_i),
      .rdata_o(hist_rdata)
  );

  // Event stage registers
  logic                                out_close_q;
  ksc_event_beat_t                     out_close_word_q;
  logic                                out_word_q;
  ksc_event_beat_t                     out_word_meta_q;
  logic            [   KSC_WORD_W-1:0] out_data_q;
  logic                                out_zero_q;
  logic                                out_mask_q;
  logic            [              6:0] out_mask_bits_q;
  logic            [HistAddrWidth-1:0] out_addr_q;
  logic            [   KSC_WORD_W-1:0] out_keep;
  logic            [   KSC_WORD_W-1:0] out_events;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_close_q      <= 1'b0;
      out_close_word_q <= '0;
      out_word_q       <= 1'b0;
      out_word_meta_q  <= '0;
      out_zero_q       <= 1'b0;
      out_mask_q       <= 1'b0;
      out_mask_bits_q  <= 7'd64;
      out_addr_q       <= '0;
    end else begin
      out_close_q <= close_valid_i;
      out_word_q  <= word_valid_i;
      if (close_valid_i) begin
        out_close_word_q <= close_word_i;
      end
      if (word_valid_i) begin
        out_word_meta_q <= word_meta_i;
        out_zero_q      <= word_zero_i;
        out_mask_q      <= word_mask_i;
        out_mask_bits_q <= word_mask_bits_i;
        out_addr_q      <= addr_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      out_data_q <= word_data_i;
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < KSC_WORD_W; bit_index++) begin
      out_keep[bit_index] = !out_mask_q || (7'(bit_index) < out_mask_bits_q);
    end
  end

  assign out_events = (out_data_q ^ (out_zero_q ? '0 : hist_rdata)) & out_keep;

  // Event history
  logic [KSC_WORD_W-1:0] prev_rdata;
  logic                  bypass_q;
  logic [KSC_WORD_W-1:0] bypass_data_q;
  logic [KSC_WORD_W-1:0] prev_events;

  ksc_ram_1r1w #(
      .DEPTH(KSC_HISTORY_DEPTH),
      .WIDTH(KSC_WORD_W)
  ) u_events (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (out_word_q),
      .waddr_i(out_addr_q),
      .wdata_i(out_events),
      .re_i   (word_valid_i),
      .raddr_i(addr_i),
      .rdata_o(prev_rdata)
  );

  // Only a one-beat round of a patch right behind its previous round meets
  // the write of that round's word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q      <= 1'b0;
      bypass_data_q <= '0;
    end else if (word_valid_i) begin
      bypass_q      <= out_word_q && out_addr_q == addr_i;
      bypass_data_q <= out_events;
    end
  end

  // Words outside a round that may pair carry no previous events, which also
  // keeps unwritten RAM words off the coder's input
  assign prev_events = bypass_q ? bypass_data_q : prev_rdata;

  always_comb begin
    word_o = out_word_meta_q;
    word_o.events = out_events;
    word_o.prev_events = out_word_meta_q.prev_data ? prev_events : '0;
  end

  assign close_valid_o = out_close_q;
  assign close_word_o  = out_close_word_q;
  assign word_valid_o  = out_word_q;

  // Assertions
  `KSC_ASSERT(PrevEventsKnown, word_valid_o && out_word_meta_q.prev_data |-> !$isunknown
                               (prev_events))
  `KSC_COVER(EventBypass, word_valid_i && out_word_q && out_addr_q == addr_i)

endmodule
