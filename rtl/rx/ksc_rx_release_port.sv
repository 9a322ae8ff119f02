// Decoder port of the release unit: the item queue and the AXI4-Stream output
// register. A release word goes out in the first cycle the register is free
// after it falls due, and it wins over every other beat. Words that fall due
// behind a held beat wait in a short queue and go out in round order. Items are sent only
// while their round is live and its word is out, and items of a round that
// is no longer live are dropped from the queue head, one per cycle. Items of
// a round whose word is still to come wait at the head, however far its
// index lies from the last word's.
`include "ksc_assert.svh"

module ksc_rx_release_port
  import ksc_pkg::*;
  import ksc_rx_release_pkg::*;
#(
    parameter  int unsigned ITEM_DEPTH = 8,
    localparam int unsigned ItemCountW = $clog2(ITEM_DEPTH + 1)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                item_valid_i,
    input  ksc_release_item_t                   item_i,
    output logic              [ ItemCountW-1:0] item_count_o,
    input  logic                                word_due_i,
    input  ksc_release_word_t                   word_i,
    input  logic              [KSC_ROUND_W-1:0] word_round_i,
    input  logic                                live_i,
    input  logic              [KSC_ROUND_W-1:0] live_index_i,
    input  logic                                seen_i,
    input  logic                                late_valid_i,
    input  ksc_late_beat_t                      late_beat_i,
    input  logic              [KSC_ROUND_W-1:0] late_round_i,
    output logic                                late_taken_o,
    output logic                                m_axis_tvalid_o,
    input  logic                                m_axis_tready_i,
    output logic              [ KSC_WORD_W-1:0] m_axis_tdata_o,
    output ksc_port_user_t                      m_axis_tuser_o,
    output logic                                m_axis_tlast_o,
    output logic                                drop_o,
    output logic                                delivered_o,
    output logic                                late_o,
    output logic                                word_drop_o,
    output logic                                fault_o
);

  localparam int unsigned RecordIndexW = $clog2(KSC_RECORDS_PER_CELL);

  // Item queue
  logic item_ready;
  logic head_valid;
  ksc_release_item_t head;
  logic head_pop;

  ksc_fifo #(
      .WIDTH($bits(ksc_release_item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_items (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(item_valid_i),
      .push_ready_o(item_ready),
      .push_data_i (item_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (item_count_o)
  );

  // Head against the live round
  logic [KSC_ROUND_W-1:0] head_lag;
  logic head_current;
  logic head_stale;

  assign head_lag = live_index_i - head.index;
  assign head_current = head_valid && seen_i && live_i && (head.index == live_index_i);
  assign head_stale = head_valid && seen_i && ksc_release_stale(head_lag, live_i);

  // Release words waiting for the register, oldest at index 0
  localparam int unsigned WordDepth = KSC_RELEASE_WORD_DEPTH;
  localparam int unsigned WordCountW = $clog2(WordDepth + 1);

  ksc_release_word_t [WordDepth-1:0] word_q;
  logic [WordDepth-1:0][KSC_ROUND_W-1:0] word_round_q;
  logic [WordCountW-1:0] word_count_q;
  ksc_release_word_t [WordDepth-1:0] word_d;
  logic [WordDepth-1:0][KSC_ROUND_W-1:0] word_round_d;
  logic [WordCountW-1:0] word_count_d;
  logic word_waiting;
  logic word_ready;
  logic word_pop;
  logic word_push;
  logic word_lost;
  ksc_release_word_t word_now;
  logic [KSC_ROUND_W-1:0] word_round_now;

  assign word_waiting = word_count_q != '0;
  assign word_ready = word_due_i || word_waiting;
  assign word_now = word_waiting ? word_q[0] : word_i;
  assign word_round_now = word_waiting ? word_round_q[0] : word_round_i;

  // Beats of the head item
  ksc_defect_cell_t head_cell;
  logic half_q;
  logic two_beats;
  logic item_done;
  ksc_defect_record_t [1:0] records;
  logic [1:0] record_valid;
  logic [1:0][RecordIndexW-1:0] record_index;

  assign head_cell = ksc_defect_cell_t'(head.data);
  assign two_beats = (head.kind == ITEM_DEFECT) && (head_cell.records > 3'd2);
  assign item_done = !two_beats || half_q;

  always_comb begin
    record_index[0] = half_q ? RecordIndexW'(2) : RecordIndexW'(0);
    record_index[1] = half_q ? RecordIndexW'(3) : RecordIndexW'(1);
    record_valid[0] = 1'b1;
    record_valid[1] = half_q ? (head_cell.records == 3'd4) : (head_cell.records >= 3'd2);
    for (int unsigned i = 0; i < 2; i++) begin
      records[i] = '0;
      if (record_valid[i]) begin
        records[i].valid = 1'b1;
        records[i].stype = head_cell.record[record_index[i]].stype;
        records[i].patch = head.patch;
        records[i].round = head.round;
        records[i].y = head_cell.record[record_index[i]].y;
        records[i].x = 5'(head_cell.record[record_index[i]].x);
      end
    end
  end

  logic [KSC_WORD_W-1:0] item_data;
  ksc_beat_kind_e item_kind;

  always_comb begin
    unique case (head.kind)
      ITEM_PATCH: begin
        item_data = head.data;
        item_kind = BEAT_PATCH;
      end
      ITEM_DEFECT: begin
        item_data = records;
        item_kind = BEAT_DEFECT;
      end
      default: begin
        item_data = head.data;
        item_kind = BEAT_BITMAP;
      end
    endcase
  end

  // Output register
  logic tvalid_q;
  logic [KSC_WORD_W-1:0] tdata_q;
  ksc_port_user_t tuser_q;
  logic tlast_q;
  logic load;
  logic send_item;
  logic send_late;
  logic discard;

  assign load = !tvalid_q || m_axis_tready_i;
  assign send_item = load && !word_ready && head_current;
  assign send_late = load && !word_ready && !send_item && late_valid_i;
  assign discard = head_stale;
  assign head_pop = (send_item && item_done) || discard;
  assign late_taken_o = send_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      tdata_q  <= '0;
      tuser_q  <= '0;
      tlast_q  <= 1'b0;
      half_q   <= 1'b0;
    end else begin
      if (load) begin
        if (word_ready) begin
          tvalid_q <= 1'b1;
          tdata_q <= word_now;
          tuser_q.kind <= BEAT_RELEASE;
          tuser_q.round <= word_round_now;
          tlast_q <= 1'b1;
        end else if (send_item) begin
          tvalid_q <= 1'b1;
          tdata_q <= item_data;
          tuser_q.kind <= item_kind;
          tuser_q.round <= head.round;
          tlast_q <= head.last && item_done;
        end else if (send_late) begin
          tvalid_q <= 1'b1;
          tdata_q <= late_beat_i;
          tuser_q.kind <= BEAT_LATE;
          tuser_q.round <= late_round_i;
          tlast_q <= 1'b1;
        end else begin
          tvalid_q <= 1'b0;
        end
      end
      if (head_pop) begin
        half_q <= 1'b0;
      end else if (send_item) begin
        half_q <= 1'b1;
      end
    end
  end

  // Word queue. A word that finds the queue full pushes the oldest one out,
  // which takes a stall of more than four periods, and the loss is counted.
  assign word_pop  = load && word_waiting;
  assign word_push = word_due_i && !(load && !word_waiting);

  always_comb begin
    word_d = word_q;
    word_round_d = word_round_q;
    word_count_d = word_count_q;
    word_lost = 1'b0;
    if (word_pop) begin
      for (int unsigned i = 0; i + 1 < WordDepth; i++) begin
        word_d[i] = word_q[i+1];
        word_round_d[i] = word_round_q[i+1];
      end
      word_count_d = word_count_q - 1'b1;
    end
    if (word_push) begin
      if (word_count_d == WordCountW'(WordDepth)) begin
        word_lost = 1'b1;
        for (int unsigned i = 0; i + 1 < WordDepth; i++) begin
          word_d[i] = word_d[i+1];
          word_round_d[i] = word_round_d[i+1];
        end
        word_count_d = word_count_d - 1'b1;
      end
      word_d[word_count_d] = word_i;
      word_round_d[word_count_d] = word_round_i;
      word_count_d = word_count_d + 1'b1;
    end
  end

  // The lost word is counted a cycle later to keep the counter off the
  // word path
  logic word_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      word_round_q <= '0;
      word_count_q <= '0;
      word_lost_q <= 1'b0;
    end else begin
      word_q <= word_d;
      word_round_q <= word_round_d;
      word_count_q <= word_count_d;
      word_lost_q <= word_lost;
    end
  end

  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o  = tdata_q;
  assign m_axis_tuser_o  = tuser_q;
  assign m_axis_tlast_o  = tlast_q;

  // Counter events
  logic taken;

  assign taken = tvalid_q && m_axis_tready_i;
  assign fault_o = tvalid_q && !m_axis_tready_i;
  assign late_o = taken && (tuser_q.kind == BEAT_LATE);
  assign delivered_o = taken && tlast_q &&
      (tuser_q.kind == BEAT_PATCH || tuser_q.kind == BEAT_DEFECT || tuser_q.kind == BEAT_BITMAP);
  assign drop_o = discard && head.last;
  assign word_drop_o = word_lost_q;

  logic unused;

  assign unused = ^head_cell.final_info;

  // Assertions
  `KSC_ASSERT_KNOWN(ControlKnown, {item_valid_i, word_due_i, live_i, m_axis_tready_i})
  `KSC_ASSERT(ItemRoom, item_valid_i |-> item_ready)
  `KSC_ASSERT(HeldBeatStable, (tvalid_q && !m_axis_tready_i) |=> (tvalid_q && $stable(tdata_q)
                              && $stable(tuser_q) && $stable(tlast_q)))
  `KSC_ASSERT(
      DefectCellHasRecords,
      (head_valid && head.kind == ITEM_DEFECT) |-> (head_cell.records != 3'd0 && head_cell.records <= 3'd4))
  `KSC_ASSERT(
      InnerCellsFull,
      (head_valid && head.kind == ITEM_DEFECT && !head.last) |-> (head_cell.records == 3'd4))
  `KSC_ASSERT(WordPendingOnlyWhenHeld, word_waiting |-> tvalid_q)
  `KSC_ASSERT(WordQueueInRange, word_count_q <= WordCountW'(WordDepth))
  `KSC_ASSERT(WordLostOnlyWhenFull, word_lost |-> (word_count_q == WordCountW'(WordDepth)))
  `KSC_ASSERT(HeadNearLive, (head_valid && seen_i) |-> (KSC_ROUND_W'(
              head.index - live_index_i + KSC_ROUND_W'(3)) <= KSC_ROUND_W'(8)))

endmodule
