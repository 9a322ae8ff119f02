// Transmit store against the send deadline: SEND_DEADLINE writes above the
// cap, a NAK just inside the deadline while both lanes run full, and a store
// filled by back-to-back segments of odd lengths
`timescale 1ns / 1ps

module tb_txlink_store;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  // Cap and reset value of SEND_DEADLINE
  localparam int unsigned DeadlineCap = 965;
  localparam int unsigned PayloadBytes = 78;
  // Originals built and not yet on the lanes. Two keep both lanes busy and the
  // writer paced by them.
  localparam int unsigned Backlog = 2;
  // A NAK replay waits at most for the segment on the lanes and the one
  // handed over behind it, 87 bytes each on two lanes, plus the pipeline
  localparam int unsigned NakMargin = 120;
  localparam int unsigned LaneSlack = 4;
  localparam logic [7:0] StatusDone = 8'd0;
  localparam logic [7:0] StatusValueRefused = 8'd3;

  logic clk;
  logic rst_n;
  logic [15:0] now;
  logic seg_valid;
  logic seg_ready;
  ksc_tx_payload_t seg;
  logic nak_valid;
  logic [KSC_SEQ_W-1:0] nak_seq;
  logic wr_valid;
  logic [7:0] wr_tag;
  logic [7:0] wr_addr;
  logic [31:0] wr_data;
  ksc_tx_cfg_t cfg;
  logic [1:0][7:0] phy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  tb_txlink_harness u_link (
      .clk_o        (clk),
      .rst_ni       (rst_n),
      .time_i       (now),
      .seg_valid_i  (seg_valid),
      .seg_ready_o  (seg_ready),
      .seg_i        (seg),
      .ret_data_i   (8'hFF),
      .ret_valid_i  (1'b0),
      .ret_locked_o (),
      .nak_valid_i  (nak_valid),
      .nak_seq_i    (nak_seq),
      .wr_valid_i   (wr_valid),
      .wr_tag_i     (wr_tag),
      .wr_addr_i    (wr_addr),
      .wr_data_i    (wr_data),
      .lane_valid_i (1'b0),
      .lane_mask_i  (2'b11),
      .cfg_o        (cfg),
      .active_mask_o(),
      .phy_o        (phy)
  );

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [7:0] tag;
    logic [7:0] address;
    logic [7:0] status;
  } ack_t;

  ack_t acks[$];
  logic [7:0] write_tag = 8'h20;

  task automatic write_register(input logic [7:0] address, input logic [31:0] data,
                                input logic [7:0] status);
    int unsigned guard;
    wr_valid <= 1'b1;
    wr_tag   <= write_tag;
    wr_addr  <= address;
    wr_data  <= data;
    @(posedge clk);
    wr_valid <= 1'b0;
    guard = 0;
    while (acks.size() == 0 && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    if (acks.size() == 0) begin
      tb_error($sformatf("no WRITE_ACK for tag %0d", write_tag));
    end else begin
      ack_t ack;
      ack = acks.pop_front();
      tb_check(ack.tag == write_tag && ack.address == address && ack.status == status, $sformatf(
               "WRITE_ACK tag %h address %h status %0d, expected %h %h %0d",
               ack.tag,
               ack.address,
               ack.status,
               write_tag,
               address,
               status
               ));
    end
    write_tag++;
  endtask

  // ---------------------------------------------------------------------------
  // Segment source
  // ---------------------------------------------------------------------------

  typedef struct {
    ksc_tx_seg_desc_t desc;
    byte unsigned payload[$];
  } segment_t;

  segment_t built[$];
  longint unsigned built_cycle[$];
  int unsigned send_count;

  task automatic send_segment(input segment_t s);
    int unsigned words;
    int unsigned this_send;
    send_count++;
    this_send = send_count;
    words = (s.payload.size() + 7) / 8;
    if (words == 0) words = 1;
    for (int w = 0; w < words; w++) begin
      int unsigned count;
      logic [63:0] data;
      bit ready_seen;
      count = (s.payload.size() > 8 * (w + 1)) ? 8 : s.payload.size() - 8 * w;
      data  = {$urandom(), $urandom()};
      for (int b = 0; b < count; b++) data[8*b+:8] = s.payload[8*w+b];
      seg_valid <= 1'b1;
      seg.desc  <= s.desc;
      seg.first <= (w == 0);
      seg.last  <= (w == words - 1);
      seg.bytes <= 4'(count);
      seg.data  <= data;
      // Ready is sampled at the falling edge, as in the transmit link testbench
      do begin
        @(negedge clk);
        ready_seen = seg_ready;
        @(posedge clk);
      end while (!ready_seen);
    end
    fork
      begin
        @(negedge clk);
        if (send_count == this_send) seg_valid <= 1'b0;
      end
    join_none
  endtask

  task automatic build(output int unsigned index);
    build_sized(PayloadBytes, index);
  endtask

  task automatic build_sized(input int unsigned length, output int unsigned index);
    segment_t s;
    s.desc = '0;
    s.desc.kind = SEG_DATA;
    s.desc.coding = 3'($urandom_range(0, 6));
    s.desc.patch = 4'($urandom_range(0, 15));
    s.desc.distance = 4'($urandom_range(1, 12));
    s.desc.round = 16'($urandom());
    s.desc.strobe_time = now;
    s.desc.length = 7'(length);
    for (int i = 0; i < length; i++) s.payload.push_back(8'($urandom()));
    index = built.size();
    built.push_back(s);
    built_cycle.push_back(cycle);
    send_segment(s);
  endtask

  // ---------------------------------------------------------------------------
  // Lane monitor
  // ---------------------------------------------------------------------------

  tb_segment_reader segments = new();
  bit aligned;
  int unsigned block_word;
  longint unsigned start_cycle;
  longint unsigned original_start[int unsigned];
  longint unsigned replay_start[int unsigned];
  int unsigned started;
  int unsigned originals;
  int unsigned replays;
  int unsigned drops;
  bit drops_allowed;

  function automatic bit payload_matches(input segment_t s, input tb_byte_queue_t payload);
    if (payload.size() != s.payload.size()) return 0;
    foreach (s.payload[i]) if (s.payload[i] != payload[i]) return 0;
    return 1;
  endfunction

  function automatic string payload_difference(input segment_t s, input tb_byte_queue_t payload);
    if (payload.size() != s.payload.size()) begin
      return $sformatf("%0d bytes, built with %0d", payload.size(), s.payload.size());
    end
    foreach (s.payload[i]) begin
      if (s.payload[i] != payload[i]) begin
        return $sformatf("byte %0d is %h, built as %h", i, payload[i], s.payload[i]);
      end
    end
    return "header";
  endfunction

  task automatic parse_byte(input byte unsigned value);
    ksc_seg_header_t fields;
    case (segments.push(
        value
    ))
      TB_READ_START: start_cycle = cycle;
      TB_READ_BAD_HEADER: tb_error($sformatf("header check failed: %h", segments.header()));
      TB_READ_HEADER: begin
        fields = segments.header();
        if (fields.kind != SEG_CONTROL && !fields.replay) begin
          original_start[fields.seq] = start_cycle;
          started++;
        end
      end
      TB_READ_DONE: begin
        fields = segments.header();
        tb_check(segments.crc_ok(), $sformatf("CRC-32 failed on segment %0d", fields.seq));
        if (fields.kind == SEG_CONTROL) begin
          if (fields.coding == CONTROL_WRITE_ACK) begin
            tb_byte_queue_t payload;
            ack_t ack;
            payload = segments.payload();
            ack.tag = payload[0];
            ack.address = payload[1];
            ack.status = payload[2];
            acks.push_back(ack);
          end
        end else if (fields.replay) begin
          int unsigned index;
          // Replays come only in the NAK case, whose numbers stay below 128
          index = fields.seq;
          if (index >= built.size()) begin
            tb_error($sformatf("replay of %0d, which was never built", index));
          end else begin
            tb_check(payload_matches(built[index], segments.payload()
                     ) && fields.patch == built[index].desc.patch, $sformatf(
                     "replay of %0d differs from the one built", index));
            tb_check(!replay_start.exists(index), $sformatf("second replay of %0d", index));
            replay_start[index] = start_cycle;
            replays++;
          end
        end else begin
          int unsigned index;
          // Originals and DROP notices keep their number order
          index = originals + drops;
          if (index >= built.size()) begin
            tb_error($sformatf("segment %0d was never built", index));
          end else if (fields.seq != 7'(index)) begin
            tb_error($sformatf("number %0d, expected %0d", fields.seq, index % 128));
            originals++;
          end else if (fields.kind == SEG_DROP) begin
            if (!drops_allowed) tb_error($sformatf("segment %0d was dropped", index));
            drops++;
          end else begin
            tb_check(payload_matches(built[index], segments.payload()
                     ) && fields.patch == built[index].desc.patch, $sformatf(
                     "segment %0d differs from the one built: %s",
                     index,
                     payload_difference(built[index], segments.payload())
                     ));
            originals++;
          end
        end
      end
      default: begin
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (!aligned && phy[0] == 8'hF6 && phy[1] == 8'hF6) begin
        aligned = 1'b1;
        block_word = 0;
      end
      if (aligned) begin
        if (block_word >= 4) begin
          parse_byte(phy[0]);
          parse_byte(phy[1]);
        end
        block_word = (block_word + 1) % 256;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic inject_nak(input int unsigned index);
    nak_valid <= 1'b1;
    nak_seq   <= 7'(index);
    @(posedge clk);
    nak_valid <= 1'b0;
  endtask

  task automatic wait_for_original(input int unsigned index);
    int unsigned guard;
    guard = 0;
    while (!original_start.exists(
        index
    ) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    tb_check(original_start.exists(index), $sformatf("segment %0d never went out", index));
  endtask

  bit source_on;
  int unsigned source_left;

  // Full lanes: a new segment whenever fewer than Backlog wait to start
  initial begin
    seg_valid = 1'b0;
    seg = '0;
    send_count = 0;
    source_on = 1'b0;
    forever begin
      @(posedge clk);
      if (source_on && source_left != 0 && built.size() - started < Backlog) begin
        int unsigned index;
        build(index);
        source_left--;
      end
    end
  end

  task automatic check_registers();
    tb_check(cfg.send_deadline == 16'(DeadlineCap), $sformatf(
             "SEND_DEADLINE resets to %0d, expected %0d", cfg.send_deadline, DeadlineCap));

    // A value above the cap is refused and leaves the register as it was
    write_register(KSC_TX_REG_SEND_DEADLINE, 32'd500, StatusDone);
    tb_check(cfg.send_deadline == 16'd500, "SEND_DEADLINE 500 not applied");
    write_register(KSC_TX_REG_SEND_DEADLINE, 32'(DeadlineCap + 1), StatusValueRefused);
    tb_check(cfg.send_deadline == 16'd500, $sformatf(
             "SEND_DEADLINE %0d after a refused write of %0d", cfg.send_deadline, DeadlineCap + 1));
    write_register(KSC_TX_REG_SEND_DEADLINE, 32'd1024, StatusValueRefused);
    write_register(KSC_TX_REG_SEND_DEADLINE, 32'h0000_FFFF, StatusValueRefused);
    tb_check(cfg.send_deadline == 16'd500, "SEND_DEADLINE changed by a refused write");
    write_register(KSC_TX_REG_SEND_DEADLINE, 32'(DeadlineCap), StatusDone);
    tb_check(cfg.send_deadline == 16'(DeadlineCap), "SEND_DEADLINE at the cap not applied");
    $display("registers: SEND_DEADLINE above %0d refused", DeadlineCap);
  endtask

  // Segment first goes out on idle lanes and both lanes then stay full. A NAK
  // for it arrives NakMargin cycles before its deadline, so its retransmission
  // must start in time and arrive intact. A NAK for second arrives just after
  // its deadline and must be ignored.
  task automatic nak_inside_deadline(input int unsigned deadline);
    int unsigned first;
    int unsigned second;
    longint unsigned due;
    int unsigned guard;

    build(first);
    build(second);
    due = built_cycle[first] + deadline;
    source_left = 40;
    source_on = 1'b1;
    wait_for_original(first);
    wait_for_original(second);

    while (cycle < due - NakMargin) @(posedge clk);
    tb_check(built.size() - started >= Backlog - 1 && source_left != 0,
             "the lanes were not full when the NAK arrived");
    inject_nak(first);

    while (cycle < built_cycle[second] + deadline + 10) @(posedge clk);
    inject_nak(second);

    guard = 0;
    while ((source_left != 0 || originals < built.size()) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    source_on = 1'b0;
    repeat (400) @(posedge clk);

    tb_check(replay_start.exists(first), $sformatf(
             "no retransmission of segment %0d for a NAK %0d cycles before its deadline",
             first,
             NakMargin
             ));
    if (replay_start.exists(first)) begin
      tb_check(replay_start[first] < due + LaneSlack, $sformatf(
               "retransmission of %0d started %0d cycles after its deadline",
               first,
               replay_start[first] - due
               ));
      $display("NAK %0d cycles before the deadline: retransmission started %0d cycles before it",
               NakMargin, due - replay_start[first]);
    end
    tb_check(!replay_start.exists(second), $sformatf(
             "segment %0d retransmitted for a NAK after its deadline", second));
    tb_check(originals == built.size(), $sformatf(
             "%0d of %0d originals went out", originals, built.size()));
    $display("full lanes: %0d originals, %0d replays, deadline %0d", originals, replays, deadline);
  endtask

  // The writer runs into the oldest byte still needed, with segment starts
  // at every offset in a RAM word. Every original must arrive as it was
  // built, and a DROP notice is allowed for a segment that waited too long.
  localparam int unsigned FillBursts = 10;
  localparam int unsigned FillSegments = 40;
  localparam int unsigned FillShortest = 57;
  // A store with less than four words free counts as full
  localparam int unsigned FullBytes = 4 * KSC_BYTES_PER_WORD;

  int unsigned least_space;
  bit filling;

  always @(posedge clk) begin
    if (filling && u_link.u_framer.space_q < least_space) begin
      least_space = u_link.u_framer.space_q;
    end
  end

  task automatic store_fill();
    int unsigned index;
    int unsigned guard;
    tb_seed_process(1);
    drops_allowed = 1'b1;
    filling = 1'b1;
    for (int burst = 0; burst < FillBursts; burst++) begin
      for (int i = 0; i < FillSegments; i++) begin
        build_sized($urandom_range(FillShortest, PayloadBytes), index);
      end
      guard = 0;
      while (originals + drops < built.size() && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      repeat (200) @(posedge clk);
    end
    filling = 1'b0;
    tb_check(originals + drops == built.size(), $sformatf(
             "%0d originals and %0d DROP notices for %0d segments", originals, drops, built.size()));
    tb_check(least_space < FullBytes, $sformatf(
             "the store never filled: at least %0d bytes free", least_space));
    $display("store fill: %0d originals, %0d DROP notices, %0d bytes free at the least",
             originals, drops, least_space);
  endtask

  initial begin
    int unsigned deadline;
    nak_valid = 1'b0;
    nak_seq = '0;
    wr_valid = 1'b0;
    wr_tag = '0;
    wr_addr = '0;
    wr_data = '0;
    source_left = 0;
    started = 0;
    originals = 0;
    replays = 0;
    drops = 0;
    drops_allowed = 1'b0;
    least_space = '1;
    filling = 1'b0;
    // The reset falls before the first edge, so two-state flops see it too
    rst_n = 1'b1;
    #0.5ns rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    check_registers();

    if ($test$plusargs("fill")) begin
      store_fill();
    end else begin
      if (!$value$plusargs("deadline=%d", deadline)) deadline = DeadlineCap;
      if (deadline != DeadlineCap) write_register(KSC_TX_REG_SEND_DEADLINE, deadline, StatusDone);
      nak_inside_deadline(deadline);
    end

    tb_finish();
  end

  initial begin
    #2ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
