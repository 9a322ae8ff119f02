// NAK retransmissions against new segments waiting, on one lane or two
`timescale 1ns / 1ps

module tb_txlink_nak;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  // Bounds of the replay protocol document (Transmit side). A segment that
  // starts more than CommitCycles after the NAK must not go ahead of the
  // retransmission, which starts within IdleCycles of the NAK or right behind
  // the segment ahead of it. A marker can fall into any of these.
  localparam int unsigned CommitCycles = 12;
  localparam int unsigned IdleCycles = 8;
  localparam int unsigned GapCycles = 1;
  localparam int unsigned MarkerCycles = 4;
  localparam int unsigned Segments = 120;
  localparam int unsigned Backlog = 4;

  logic clk;
  logic rst_n;
  logic [15:0] now;
  logic seg_valid;
  logic seg_ready;
  ksc_tx_payload_t seg;
  logic nak_valid;
  logic [KSC_SEQ_W-1:0] nak_seq;
  logic lane_valid;
  ksc_lane_mask_t lane_wanted;
  ksc_lane_mask_t active_mask;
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
      .wr_valid_i   (1'b0),
      .wr_tag_i     (8'h00),
      .wr_addr_i    (8'h00),
      .wr_data_i    (32'h0),
      .lane_valid_i (lane_valid),
      .lane_mask_i  (lane_wanted),
      .cfg_o        (),
      .active_mask_o(active_mask),
      .phy_o        (phy)
  );

  // ---------------------------------------------------------------------------
  // Segment source
  // ---------------------------------------------------------------------------

  typedef struct {
    ksc_tx_seg_desc_t desc;
    byte unsigned payload[$];
  } segment_t;

  segment_t built[$];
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

  // Short segments, as PAIR and sparse rounds at d = 25 give
  task automatic build();
    segment_t s;
    int unsigned length;
    length = $urandom_range(4, 40);
    s.desc = '0;
    s.desc.kind = SEG_DATA;
    s.desc.coding = 3'($urandom_range(0, 6));
    s.desc.patch = 4'($urandom_range(0, 15));
    s.desc.distance = 4'($urandom_range(1, 12));
    s.desc.round = 16'($urandom());
    s.desc.strobe_time = now;
    s.desc.length = 7'(length);
    for (int i = 0; i < length; i++) s.payload.push_back(8'($urandom()));
    built.push_back(s);
    send_segment(s);
  endtask

  // ---------------------------------------------------------------------------
  // Lane monitor
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned start;
    longint unsigned finish;
    bit replay;
    int unsigned seq;
  } sent_t;

  tb_segment_reader segments = new();
  bit aligned;
  int unsigned block_word;
  longint unsigned start_cycle;
  sent_t sent[$];
  int unsigned started;
  int unsigned originals;
  int unsigned statuses;
  longint unsigned replay_start[int unsigned];

  function automatic bit payload_matches(input segment_t s, input tb_byte_queue_t payload);
    if (payload.size() != s.payload.size()) return 0;
    foreach (s.payload[i]) if (s.payload[i] != payload[i]) return 0;
    return 1;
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
        if (fields.kind != SEG_CONTROL && !fields.replay) started++;
      end
      TB_READ_DONE: begin
        sent_t entry;
        fields = segments.header();
        tb_check(segments.crc_ok(), $sformatf("CRC-32 failed on segment %0d", fields.seq));
        entry.start = start_cycle;
        entry.finish = cycle;
        entry.replay = fields.replay;
        entry.seq = fields.seq;
        sent.push_back(entry);
        if (fields.kind == SEG_CONTROL) begin
          if (fields.coding == CONTROL_STATUS) statuses++;
        end else if (fields.kind == SEG_DROP) begin
          tb_error($sformatf("segment %0d was dropped", fields.seq));
        end else if (fields.seq >= built.size()) begin
          tb_error($sformatf("segment %0d was never built", fields.seq));
        end else begin
          tb_check(payload_matches(built[fields.seq], segments.payload()), $sformatf(
                   "segment %0d differs from the one built (replay %0d)", fields.seq, fields.replay
                   ));
          if (fields.replay) begin
            tb_check(!replay_start.exists(fields.seq), $sformatf(
                     "second replay of %0d", fields.seq));
            replay_start[fields.seq] = start_cycle;
          end else begin
            originals++;
          end
        end
      end
      default: begin
      end
    endcase
  endtask

  // Data words only; a block's mask holds from its marker on
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (!aligned && phy[0] == 8'hF6 && phy[1] == 8'hF6) begin
        aligned = 1'b1;
        block_word = 0;
      end
      if (aligned) begin
        if (block_word >= 4) begin
          parse_byte(phy[0]);
          if (active_mask == 2'b11) parse_byte(phy[1]);
        end
        block_word = (block_word + 1) % 256;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned arrival;
    int unsigned seq;
    int unsigned waiting;
  } nak_t;

  nak_t naks[$];
  bit source_on;

  // Bursts with short pauses, so that STATUS segments fall between them
  initial begin
    seg_valid = 1'b0;
    seg = '0;
    send_count = 0;
    source_on = 1'b0;
    forever begin
      @(posedge clk);
      if (source_on && built.size() < Segments && built.size() - started < Backlog) begin
        build();
        if ($urandom_range(0, 24) == 0) repeat ($urandom_range(20, 60)) @(posedge clk);
      end
    end
  end

  // Each NAK names a recent original that has started and has no replay yet
  task automatic send_naks();
    int unsigned guard;
    int unsigned seq;
    guard = 0;
    while (started < 8 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    while (built.size() < Segments && guard < 50000) begin
      repeat ($urandom_range(30, 120)) @(posedge clk);
      seq = started - 1 - $urandom_range(0, 3);
      if (!replay_start.exists(seq) && !naks_named(seq)) begin
        nak_valid <= 1'b1;
        nak_seq <= 7'(seq);
        @(posedge clk);
        nak_valid <= 1'b0;
      end
      guard++;
    end
  endtask

  // Arrival in the monitor's cycle count
  always @(posedge clk) begin
    if (nak_valid === 1'b1) begin
      nak_t nak;
      nak.arrival = cycle;
      nak.seq = nak_seq;
      nak.waiting = built.size() - started;
      naks.push_back(nak);
    end
  end

  function automatic bit naks_named(input int unsigned seq);
    foreach (naks[i]) if (naks[i].seq == seq) return 1;
    return 0;
  endfunction

  // Checks of one NAK against the order bound
  int unsigned with_backlog;
  int unsigned worst_wait;
  int unsigned worst_commit;
  int unsigned worst_gap;
  int unsigned worst_idle;

  function automatic void check_nak(input nak_t nak);
    longint unsigned replay;
    longint unsigned ahead_end;
    longint unsigned limit;
    bit ahead_any;
    if (!replay_start.exists(nak.seq)) begin
      tb_error($sformatf("no retransmission of %0d for its NAK at cycle %0d", nak.seq, nak.arrival));
      return;
    end
    replay = replay_start[nak.seq];
    if (nak.waiting != 0) with_backlog++;
    if (replay - nak.arrival > worst_wait) worst_wait = replay - nak.arrival;

    ahead_any = 1'b0;
    ahead_end = 0;
    foreach (sent[i]) begin
      if (sent[i].start < replay && sent[i].finish >= nak.arrival) begin
        if (!sent[i].replay) begin
          if (sent[i].start > nak.arrival && sent[i].start - nak.arrival > worst_commit) begin
            worst_commit = sent[i].start - nak.arrival;
          end
          tb_check(sent[i].start <= nak.arrival + CommitCycles + MarkerCycles, $sformatf(
                   "NAK of %0d at cycle %0d: segment %0d started at %0d ahead of its retransmission at %0d",
                   nak.seq,
                   nak.arrival,
                   sent[i].seq,
                   sent[i].start,
                   replay
                   ));
        end
        if (!ahead_any || sent[i].finish > ahead_end) ahead_end = sent[i].finish;
        ahead_any = 1'b1;
      end
    end

    if (ahead_any && replay > ahead_end && replay - ahead_end > worst_gap) begin
      worst_gap = replay - ahead_end;
    end
    if (!ahead_any && replay - nak.arrival > worst_idle) worst_idle = replay - nak.arrival;

    limit = nak.arrival + IdleCycles + MarkerCycles;
    if (ahead_any && ahead_end + GapCycles + MarkerCycles > limit) begin
      limit = ahead_end + GapCycles + MarkerCycles;
    end
    tb_check(replay <= limit, $sformatf(
             "NAK of %0d at cycle %0d: retransmission started at %0d, bound %0d",
             nak.seq,
             nak.arrival,
             replay,
             limit
             ));
  endfunction

  initial begin
    int unsigned lanes;
    int unsigned guard;
    tb_seed_process(1);
    nak_valid = 1'b0;
    nak_seq = '0;
    lane_valid = 1'b0;
    lane_wanted = 2'b11;
    started = 0;
    originals = 0;
    statuses = 0;
    with_backlog = 0;
    worst_wait = 0;
    worst_commit = 0;
    worst_gap = 0;
    worst_idle = 0;
    if (!$value$plusargs("lanes=%d", lanes)) lanes = 2;
    rst_n = 1'b1;
    #0.5ns rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // One lane from the second block on
    if (lanes == 1) begin
      lane_valid  <= 1'b1;
      lane_wanted <= 2'b01;
      @(posedge clk);
      lane_valid <= 1'b0;
      guard = 0;
      while (active_mask != 2'b01 && guard < 1000) begin
        @(posedge clk);
        guard++;
      end
      tb_check(active_mask == 2'b01, "the lanes did not go to one lane");
    end
    repeat (20) @(posedge clk);

    source_on = 1'b1;
    send_naks();
    guard = 0;
    while (originals < built.size() && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    source_on = 1'b0;

    // One more NAK on idle lanes
    repeat (40) @(posedge clk);
    nak_valid <= 1'b1;
    nak_seq   <= 7'(Segments - 1);
    @(posedge clk);
    nak_valid <= 1'b0;
    repeat (400) @(posedge clk);

    tb_check(originals == Segments, $sformatf("%0d of %0d originals went out", originals, Segments));
    foreach (naks[i]) check_nak(naks[i]);
    tb_check(with_backlog * 2 >= naks.size() && naks.size() >= 10, $sformatf(
             "%0d NAKs, %0d with new segments waiting", naks.size(), with_backlog));
    $display("%0d lane(s): %0d NAKs, %0d with new segments waiting, %0d STATUS", lanes, naks.size(),
             with_backlog, statuses);
    $display("longest wait %0d, latest start ahead %0d, longest gap %0d, idle start %0d cycles",
             worst_wait, worst_commit, worst_gap, worst_idle);
    tb_finish();
  end

  initial begin
    #2ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
