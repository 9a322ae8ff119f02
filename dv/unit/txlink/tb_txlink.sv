// Transmit link: framer, lane transmitter, return lane and registers, with
// directed cases for the transmit rules of the replay protocol
`timescale 1ns / 1ps

module tb_txlink;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Segments = 300;
  localparam int unsigned ModelCase1Delays[5] = '{0, 2, 3, 5, 30};

  logic clk;
  logic rst_n;
  logic [15:0] now;
  logic seg_valid;
  logic seg_ready;
  ksc_tx_payload_t seg;
  logic [7:0] ret_data;
  logic ret_valid;
  logic ret_locked;
  logic inject_valid;
  logic [KSC_SEQ_W-1:0] inject_seq;
  ksc_tx_cfg_t cfg;
  logic [1:0][7:0] phy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // Directed NAKs go in beside the return lane's, in the exact cycle chosen.
  // The testbench drives its own reset, which it pulses in mid-traffic with
  // nonblocking writes at clock edges.
  tb_txlink_harness #(
      .RETURN_LANE(1'b1)
  ) u_link (
      .clk_o        (clk),
      .rst_ni       (rst_n),
      .time_i       (now),
      .seg_valid_i  (seg_valid),
      .seg_ready_o  (seg_ready),
      .seg_i        (seg),
      .ret_data_i   (ret_data),
      .ret_valid_i  (ret_valid),
      .ret_locked_o (ret_locked),
      .nak_valid_i  (inject_valid),
      .nak_seq_i    (inject_seq),
      .wr_valid_i   (1'b0),
      .wr_tag_i     (8'h00),
      .wr_addr_i    (8'h00),
      .wr_data_i    (32'h0),
      .lane_valid_i (1'b0),
      .lane_mask_i  (2'b11),
      .cfg_o        (cfg),
      .active_mask_o(),
      .phy_o        (phy)
  );

  // ---------------------------------------------------------------------------
  // Segment source
  // ---------------------------------------------------------------------------

  typedef struct {
    ksc_tx_seg_desc_t desc;
    byte unsigned payload[$];
    time built;
  } segment_t;

  segment_t        built          [$];  // every segment in build order
  int unsigned     build_count;
  bit              source_on;
  int unsigned     gap_max;
  bit              stale_strobe;
  longint unsigned last_word_cycle[int unsigned];
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  int unsigned send_count;

  task automatic send_segment(input segment_t s);
    int unsigned words;
    int unsigned this_send;
    send_count++;
    this_send = send_count;
    words = (s.payload.size() + 7) / 8;
    if (words == 0) words = 1;
    for (int w = 0; w < words; w++) begin
      seg_valid <= 1'b1;
      seg.desc  <= s.desc;
      seg.first <= (w == 0);
      seg.last  <= (w == words - 1);
      begin
        int unsigned count;
        logic [63:0] data;
        count = (s.payload.size() > 8 * (w + 1)) ? 8 : s.payload.size() - 8 * w;
        data  = {$urandom(), $urandom()};
        for (int b = 0; b < count; b++) data[8*b+:8] = s.payload[8*w+b];
        seg.bytes <= 4'(count);
        seg.data  <= data;
      end
      // The ready is read at the falling edge, because simulators differ in
      // whether a process woken by the rising edge sees the flops before or
      // after they update
      begin
        bit ready_seen;
        do begin
          @(negedge clk);
          ready_seen = seg_ready;
          @(posedge clk);
        end while (!ready_seen);
      end
    end
    last_word_cycle[build_count] = cycle;

    // Valid drops at the falling edge unless another segment has started by then. Clearing it
    // here, in the same time step as the next segment sets it, loses the set in Verilator.
    fork
      begin
        @(negedge clk);
        if (send_count == this_send) seg_valid <= 1'b0;
      end
    join_none
  endtask

  function automatic segment_t random_segment();
    segment_t s;
    int unsigned length;
    s.desc = '0;
    s.desc.patch = 4'($urandom_range(0, 15));
    s.desc.distance = 4'($urandom_range(1, 12));
    s.desc.round = 16'($urandom());
    s.desc.strobe_time = stale_strobe ? now - 16'd2000 : now;
    if ($urandom_range(0, 7) == 0) begin
      s.desc.kind = SEG_ERASURE;
      s.desc.coding = 3'($urandom_range(0, 2));
      length = 0;
    end else begin
      s.desc.kind = SEG_DATA;
      s.desc.coding = 3'($urandom_range(0, 6));
      s.desc.reset = 1'($urandom());
      length = $urandom_range(0, 2) == 0 ? $urandom_range(0, 78) : $urandom_range(0, 12);
    end
    s.desc.length = 7'(length);
    for (int i = 0; i < length; i++) s.payload.push_back(8'($urandom()));
    return s;
  endfunction

  initial begin
    tb_seed_process(1);
    seg_valid = 1'b0;
    seg = '0;
    build_count = 0;
    send_count = 0;
    wait (rst_n === 1'b1);
    forever begin
      @(posedge clk);
      if (source_on) begin
        segment_t s;
        s = random_segment();
        s.built = $time;
        built.push_back(s);
        send_segment(s);
        build_count++;
        repeat ($urandom_range(0, gap_max)) @(posedge clk);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Return lane: blocks with markers, messages between idle bytes
  // ---------------------------------------------------------------------------

  byte unsigned return_queue[$];
  int unsigned  return_word;

  task automatic queue_message(input byte unsigned message[$]);
    message.push_back(ref_crc8(message));
    foreach (message[i]) return_queue.push_back(message[i]);
  endtask

  task automatic send_nak(input int unsigned number);
    queue_message('{8'h01, 8'(number)});
  endtask

  task automatic send_write(input byte unsigned tag, input byte unsigned address,
                            input logic [31:0] data);
    queue_message('{8'h02, tag, address, data[7:0], data[15:8], data[23:16], data[31:24]});
  endtask

  task automatic send_lane(input byte unsigned mask);
    queue_message('{8'h03, mask});
  endtask

  // A WRITE whose check byte is wrong in one bit
  task automatic send_bad_write(input byte unsigned tag, input byte unsigned address,
                                input logic [31:0] data);
    byte unsigned message[$];
    message = '{8'h02, tag, address, data[7:0], data[15:8], data[23:16], data[31:24]};
    message.push_back(ref_crc8(message) ^ 8'h01);
    foreach (message[i]) return_queue.push_back(message[i]);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_data <= 8'hFF;
      ret_valid <= 1'b0;
      return_word <= 0;
    end else begin
      byte unsigned marker[$];
      ret_valid <= 1'b1;
      marker = '{8'hF6, 8'h20, 8'h00};
      marker.push_back(ref_crc8(marker));
      if (return_word < 4) begin
        ret_data <= marker[return_word];
      end else if (return_queue.size() != 0) begin
        ret_data <= return_queue.pop_front();
      end else begin
        ret_data <= 8'hFF;
      end
      return_word <= (return_word + 1) % 256;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane monitor: markers, de-striping, segment parser
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [39:0] header;
    byte unsigned payload[$];
    longint unsigned end_cycle;
  } received_t;

  received_t received[$];
  int unsigned marker_count;
  int unsigned block_word;
  bit aligned;
  logic [1:0] block_mask;
  byte unsigned marker_bytes[2][4];

  // Parser state; a marker that falls inside a header is checked once the length is known
  bit pointer_pending;
  longint unsigned segment_start_cycle;
  longint unsigned first_on_lanes[int unsigned];  // originals, by number
  longint unsigned last_on_lanes[int unsigned];
  int unsigned pointer_value;
  int unsigned pointer_offset;
  tb_segment_reader segments = new();

  task automatic parse_byte(input byte unsigned value);
    ksc_seg_header_t fields;
    case (segments.push(
        value
    ))
      TB_READ_START: segment_start_cycle = cycle;
      TB_READ_BAD_HEADER: tb_error($sformatf("header check failed: %h", segments.header()));
      TB_READ_HEADER: begin
        fields = segments.header();
        if (fields.kind != SEG_CONTROL && !fields.replay) begin
          first_on_lanes[fields.seq] = segment_start_cycle;
        end
        if (pointer_pending) begin
          pointer_pending = 1'b0;
          tb_check(pointer_value == segments.total - pointer_offset, $sformatf(
                   "marker pointer %0d, segment in flight had %0d bytes left",
                   pointer_value,
                   segments.total - pointer_offset
                   ));
        end
      end
      TB_READ_DONE: begin
        received_t r;
        tb_check(segments.crc_ok(), $sformatf("CRC-32 failed on segment %p", segments.bytes));
        r.header = segments.header();
        r.payload = segments.payload();
        r.end_cycle = cycle;
        fields = r.header;
        if (fields.kind != SEG_CONTROL && !fields.replay) last_on_lanes[fields.seq] = cycle;
        received.push_back(r);
      end
      default: begin
      end
    endcase
  endtask

  function automatic int unsigned bytes_left();
    if (!segments.active) return 0;
    if (segments.total == 0) return 1023;
    return segments.total - segments.bytes.size();
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (!aligned && phy[0] == 8'hF6 && phy[1] == 8'hF6) begin
        aligned = 1'b1;
        block_word = 0;
      end
      if (aligned) begin
        if (block_word < 4) begin
          for (int l = 0; l < 2; l++) marker_bytes[l][block_word] = phy[l];
          if (block_word == 3) begin
            for (int l = 0; l < 2; l++) begin
              byte unsigned m[$];
              logic [9:0] marker_pointer;
              m = '{marker_bytes[l][0], marker_bytes[l][1], marker_bytes[l][2]};
              tb_check(m[0] == 8'hF6 && ref_crc8(m) == marker_bytes[l][3] && m[1][4] == l[0],
                       $sformatf("bad marker on lane %0d: %p", l, marker_bytes[l]));
              tb_check(m[1][7] == (marker_count < 8), $sformatf(
                       "restart flag %0d in block %0d", m[1][7], marker_count));
              marker_pointer = {m[1][1:0], m[2]};
              if (segments.active && segments.total == 0) begin
                pointer_pending = 1'b1;
                pointer_value   = marker_pointer;
                pointer_offset  = segments.bytes.size();
              end else if (marker_pointer != bytes_left()) begin
                tb_error($sformatf(
                         "marker pointer %0d, segment in flight has %0d bytes left",
                         marker_pointer,
                         bytes_left()
                         ));
              end
              block_mask = m[1][6:5];
            end
            marker_count++;
          end
        end else if (block_mask == 2'b11) begin
          parse_byte(phy[0]);
          parse_byte(phy[1]);
        end else begin
          int unsigned active;
          active = block_mask[0] ? 0 : 1;
          tb_check(phy[1-active] == 8'hFF, $sformatf("inactive lane carries %h", phy[1-active]));
          parse_byte(phy[active]);
        end
        block_word = (block_word + 1) % 256;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  int unsigned originals;
  int unsigned drops;
  int unsigned replays;
  int unsigned statuses;
  int unsigned acks[$];
  logic [63:0] last_status;
  int unsigned next_original;
  longint unsigned worst_latency;
  int unsigned replay_seen[int unsigned];

  function automatic bit payload_matches(input segment_t s, input received_t r);
    if (r.payload.size() != s.payload.size()) return 0;
    foreach (s.payload[i]) if (s.payload[i] != r.payload[i]) return 0;
    return 1;
  endfunction

  task automatic check_received();
    while (received.size() != 0) begin
      received_t r;
      ksc_seg_header_t h;
      r = received.pop_front();
      h = r.header;
      if (h.kind == SEG_CONTROL) begin
        logic [63:0] value;
        value = '0;
        foreach (r.payload[i]) value[8*i+:8] = r.payload[i];
        if (h.coding == CONTROL_STATUS && h.length == 8) begin
          statuses++;
          last_status = value;
        end else if (h.coding == CONTROL_WRITE_ACK && h.length == 4) begin
          acks.push_back(int'(value[31:0]));
        end else begin
          tb_error($sformatf("bad CONTROL header %h", r.header));
        end
        continue;
      end
      if (h.replay) begin
        int unsigned index;
        replays++;
        index = next_original - ((next_original - h.seq) % 128);
        if ((next_original - h.seq) % 128 == 0 || (next_original - h.seq) % 128 > 64) begin
          tb_error($sformatf("replay of %0d, which was not sent (next %0d)", h.seq, next_original));
        end else begin
          tb_check(!replay_seen.exists(index), $sformatf("second replay of segment %0d", index));
          replay_seen[index] = 1;
          tb_check(payload_matches(built[index], r
                   ) && h.patch == built[index].desc.patch && h.kind == built[index].desc.kind,
                   $sformatf("replay of %0d does not match the original", index));
        end
        continue;
      end
      if (next_original >= built.size()) begin
        tb_error($sformatf("segment %h arrived count_before it was built", r.header));
        continue;
      end
      begin
        segment_t s;
        bit same_header;
        bit same_body;
        s = built[next_original];
        tb_check(h.seq == 7'(next_original), $sformatf(
                 "sequence %0d, expected %0d", h.seq, next_original % 128));
        same_header = h.patch == s.desc.patch && h.distance == s.desc.distance &&
            h.round == s.desc.round[3:0];
        tb_check(same_header, $sformatf(
                 "segment %0d header %h does not match %p", next_original, r.header, s.desc));
        if (h.kind == SEG_DROP) begin
          drops++;
          tb_check(h.length == 0 && h.coding == 0, $sformatf("DROP with fields %h", r.header));
        end else begin
          originals++;
          same_body = h.kind == s.desc.kind && h.coding == s.desc.coding &&
              h.reset == s.desc.reset && payload_matches(s, r);
          tb_check(same_body, $sformatf("segment %0d differs: got %h", next_original, r.header));
          if (last_word_cycle.exists(
                  next_original
              ) && r.end_cycle - last_word_cycle[next_original] > worst_latency) begin
            worst_latency = r.end_cycle - last_word_cycle[next_original];
          end
        end
        next_original++;
      end
    end
  endtask

  always @(posedge clk) check_received();

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic wait_drained();
    int unsigned guard;
    guard = 0;
    while (source_on || seg_valid || next_original < built.size()) begin
      @(posedge clk);
      guard++;
      if (guard > 200000) begin
        $display(
            "built %0d started %0d decided %0d job %0b ahead %0d ready %0b valid %0b space %0d",
            u_link.u_framer.built_seq_q, u_link.u_framer.u_sched.start_seq_q,
            u_link.u_framer.u_sched.decided_seq_q, u_link.u_framer.u_sched.job_valid_q,
            u_link.u_framer.u_sched.ahead_i, seg_ready, seg_valid, u_link.u_framer.space_q);
        tb_error($sformatf("link did not drain: %0d of %0d", next_original, built.size()));
        return;
      end
    end
    repeat (200) @(posedge clk);
  endtask

  task automatic run_segments(input int unsigned count);
    int unsigned target;
    target = build_count + count;
    source_on = 1'b1;
    while (build_count < target) @(posedge clk);
    source_on = 1'b0;
    wait_drained();
  endtask

  task automatic expect_ack(input byte unsigned tag, input byte unsigned address,
                            input byte unsigned status);
    int unsigned guard;
    guard = 0;
    while (acks.size() == 0 && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    if (acks.size() == 0) begin
      tb_error($sformatf("no WRITE_ACK for tag %0d", tag));
    end else begin
      int unsigned ack;
      ack = acks.pop_front();
      tb_check(ack == {8'h00, status, address, tag}, $sformatf(
               "WRITE_ACK %h, expected tag %h address %h status %h", ack, tag, address, status));
    end
  endtask


  // ---------------------------------------------------------------------------
  // Directed replay cases. Expected outcomes follow the transmit rules of the
  // replay protocol: a NAK books a retransmission only for a live entry whose
  // original has started on the lanes and that has no replay booked yet.
  // ---------------------------------------------------------------------------

  // Cycles from the framer handing a byte to the lanes to the monitor seeing
  // it. A NAK this far ahead of the first byte on the lanes certainly came
  // before the original started.
  localparam int unsigned LaneSlack = 4;
  localparam int unsigned SweepBound = 700;

  int unsigned  expected_ignored;
  byte unsigned write_tag = 8'h40;

  task automatic write_register(input byte unsigned address, input logic [31:0] data);
    send_write(write_tag, address, data);
    expect_ack(write_tag, address, 8'h00);
    write_tag++;
  endtask

  task automatic build_directed(input int unsigned length, input int unsigned age,
                                output int unsigned index);
    segment_t s;
    s.desc = '0;
    s.desc.kind = SEG_DATA;
    s.desc.coding = 3'($urandom_range(0, 6));
    s.desc.patch = 4'($urandom_range(0, 15));
    s.desc.distance = 4'($urandom_range(1, 12));
    s.desc.round = 16'($urandom());
    s.desc.strobe_time = now - 16'(age);
    s.desc.length = 7'(length);
    for (int i = 0; i < length; i++) s.payload.push_back(8'($urandom()));
    s.built = $time;
    index   = build_count;
    first_on_lanes.delete(index % 128);
    last_on_lanes.delete(index % 128);
    built.push_back(s);
    send_segment(s);
    build_count++;
  endtask

  task automatic inject_nak(input int unsigned index, output longint unsigned when);
    inject_valid <= 1'b1;
    inject_seq   <= 7'(index);
    when = cycle;
    @(posedge clk);
    inject_valid <= 1'b0;
  endtask

  task automatic wait_on_lanes(input int unsigned index, input bit till_end);
    int unsigned guard;
    guard = 0;
    while (!(till_end ? last_on_lanes.exists(
        index % 128
    ) : first_on_lanes.exists(
        index % 128
    ))) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        tb_error($sformatf("segment %0d never reached the lanes", index));
        return;
      end
    end
  endtask

  task automatic expect_replays(input string name, input int unsigned index, input bit wanted);
    tb_check(replay_seen.exists(index) == wanted, $sformatf(
             "%s: segment %0d %s a replay", name, index, wanted ? "has no" : "has"));
  endtask

  task automatic directed_rules();
    int unsigned long_index;
    int unsigned short_index;
    int unsigned index;
    int unsigned first_index;
    longint unsigned when;

    // A NAK for an original that has not gone out is ignored, and once it has
    // gone out the NAK books exactly one retransmission
    wait_drained();
    build_directed(78, 0, long_index);
    build_directed(8, 0, short_index);
    repeat (10) @(posedge clk);
    tb_check(!first_on_lanes.exists(short_index % 128) && first_on_lanes.exists(long_index % 128),
             $sformatf("not sent: segment %0d is not queued behind %0d", short_index, long_index));
    inject_nak(short_index, when);
    expected_ignored++;
    wait_on_lanes(short_index, 1'b1);
    repeat (200) @(posedge clk);
    expect_replays("not sent", short_index, 1'b0);
    inject_nak(short_index, when);
    repeat (200) @(posedge clk);
    expect_replays("sent", short_index, 1'b1);
    inject_nak(short_index, when);
    expected_ignored++;
    repeat (200) @(posedge clk);

    $display("directed: not sent, sent, replayed done");

    // A DROP entry answers no NAK
    build_directed(8, 2000, index);
    wait_on_lanes(index, 1'b1);
    inject_nak(index, when);
    expected_ignored++;
    repeat (200) @(posedge clk);
    expect_replays("DROP", index, 1'b0);

    // The entry dies when its deadline passes, and stays dead after the
    // 16-bit time has wrapped back close to its deadline reference. Each
    // case has its own segment, so that no earlier NAK can have marked it.
    build_directed(8, 0, first_index);
    build_directed(8, 0, index);
    wait_on_lanes(index, 1'b1);
    repeat (KSC_SEND_DEADLINE_DEFAULT + SweepBound) @(posedge clk);
    inject_nak(first_index, when);
    expected_ignored++;
    repeat (200) @(posedge clk);
    expect_replays("deadline", first_index, 1'b0);
    while (16'(now - built[index].desc.strobe_time) != 16'd300) @(posedge clk);
    inject_nak(index, when);
    expected_ignored++;
    repeat (200) @(posedge clk);
    expect_replays("deadline after time wrap", index, 1'b0);

    $display("directed: DROP and deadline done");

    // The longest deadline from here, so that the window retires entries
    // well before their deadlines pass
    write_register(KSC_TX_REG_SEND_DEADLINE, 32'd965);

    // 64 newer numbers retire an entry, 63 do not
    build_directed(8, 0, first_index);
    for (int i = 0; i < 64; i++) build_directed(8, 0, index);
    wait_drained();
    inject_nak(first_index, when);
    expected_ignored++;
    inject_nak(first_index + 1, when);
    repeat (300) @(posedge clk);
    expect_replays("64 newer", first_index, 1'b0);
    expect_replays("63 newer", first_index + 1, 1'b1);

    $display("directed: window retirement done");

    // Model case 3: a late original books a copy, which waits behind new
    // segments until 64 newer numbers exist and must then never go out. The
    // new segments are empty, so the lanes are free again before the late
    // one's deadline.
    write_register(KSC_TX_REG_RETRY_HORIZON, 32'd300);
    build_directed(78, 350, first_index);
    for (int i = 0; i < 70; i++) build_directed(0, 0, index);
    wait_drained();
    repeat (500) @(posedge clk);
    expect_replays("model case 3", first_index, 1'b0);

    // The copy is booked when the original ends, so a later NAK is ignored
    build_directed(78, 350, index);
    wait_on_lanes(index, 1'b1);
    repeat (20) @(posedge clk);
    inject_nak(index, when);
    expected_ignored++;
    repeat (300) @(posedge clk);
    expect_replays("copy then NAK", index, 1'b1);

    // A NAK while the late original is still on the lanes books the
    // retransmission, and the end of the original books no copy
    build_directed(78, 350, index);
    wait_on_lanes(index, 1'b0);
    repeat (LaneSlack + 4) @(posedge clk);
    tb_check(!last_on_lanes.exists(index % 128), $sformatf(
             "NAK then copy: segment %0d ended too early for the case", index));
    inject_nak(index, when);
    repeat (300) @(posedge clk);
    expect_replays("NAK then copy", index, 1'b1);

    // A NAK for a copy that still waits behind new segments takes its place
    // and goes out ahead of them, and the copy is not sent as well
    wait_drained();
    build_directed(78, 350, index);
    fork
      begin
        for (int i = 0; i < 24; i++) build_directed(78, 0, first_index);
      end
      begin
        wait_on_lanes(index, 1'b1);
        repeat (20) @(posedge clk);
        inject_nak(index, when);
        repeat (200) @(posedge clk);
        expect_replays("NAK takes the copy's place", index, 1'b1);
        tb_check(!last_on_lanes.exists((index + 24) % 128),
                 "NAK takes the copy's place: the new segments drained before the check");
      end
    join
    wait_drained();
    repeat (300) @(posedge clk);

    // Twenty late originals back to back. The first 19 book their copies
    // while newer originals still wait, and the stack keeps the newest 16 of
    // them; the first copy goes out before the last original ends. So the
    // three oldest get no copy, and a NAK for one of them still books its
    // retransmission. Segments of 32 bytes let all 16 copies start before
    // their deadlines, and the NAK comes while they go out.
    write_register(KSC_TX_REG_RETRY_HORIZON, 32'd30);
    build_directed(32, 40, first_index);
    for (int i = 0; i < 19; i++) build_directed(32, 40, index);
    wait_drained();
    inject_nak(first_index, when);
    repeat (2000) @(posedge clk);
    for (int i = 1; i < 20; i++) begin
      expect_replays("copy stack of 16", first_index + i, i >= 3);
    end
    expect_replays("NAK after the copy left the stack", first_index, 1'b1);

    write_register(KSC_TX_REG_RETRY_HORIZON, 32'h0000_FFFF);
    write_register(KSC_TX_REG_SEND_DEADLINE, KSC_SEND_DEADLINE_DEFAULT);
  endtask

  // Transmitter reset with the testbench's own state cleared
  task automatic reset_transmitter();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    built.delete();
    build_count   = 0;
    next_original = 0;
    replay_seen.delete();
    last_word_cycle.delete();
    received.delete();
    first_on_lanes.delete();
    last_on_lanes.delete();
    return_queue.delete();
    acks.delete();
    segments.clear();
    pointer_pending = 1'b0;
    aligned = 1'b0;
    marker_count = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    while (!ret_locked) @(posedge clk);
  endtask

  // Model case 1: after a transmitter reset, a NAK for the new segment 0
  // that arrives before segment 0 has gone out is ignored, and segment 0 is
  // delivered once
  task automatic model_case_1(input int unsigned delay);
    int unsigned index;
    int unsigned originals_before;
    longint unsigned when;
    bit checked;
    bit wanted;
    reset_transmitter();
    originals_before = originals;
    fork
      build_directed(40, 0, index);
      begin
        do @(negedge clk); while (!(seg_valid && seg_ready));
        @(posedge clk);
        repeat (delay) @(posedge clk);
        inject_nak(0, when);
      end
    join
    wait_drained();
    repeat (4500) @(posedge clk);
    tb_check(originals == originals_before + 1, $sformatf(
             "model case 1: %0d originals after reset", originals - originals_before));
    checked = 1'b1;
    wanted  = 1'b0;
    if (!first_on_lanes.exists(0)) begin
      tb_error("model case 1: segment 0 never went out");
      checked = 1'b0;
    end else if (when + LaneSlack < first_on_lanes[0]) begin
      wanted = 1'b0;
    end else if (when > first_on_lanes[0]) begin
      wanted = 1'b1;
    end else begin
      checked = 1'b0;
    end
    $display(
        "model case 1: NAK %0d cycles after the first word, %0s", delay,
        !checked ? "too close to the first byte to judge" : wanted ? "after the first byte" : "before the first byte");
    if (checked) begin
      expect_replays($sformatf("model case 1, NAK %0d cycles after the first word", delay), 0,
                     wanted);
      tb_check(last_status[47:32] == 16'(!wanted), $sformatf(
               "model case 1: %0d NAKs ignored, expected %0d", last_status[47:32], !wanted));
    end
  endtask

  initial begin
    tb_seed_process(0);
    expected_ignored = 0;
    inject_valid = 1'b0;
    inject_seq = '0;
    source_on = 1'b0;
    gap_max = 20;
    stale_strobe = 1'b0;
    worst_latency = 0;
    next_original = 0;
    // The reset falls before the first edge, so two-state flops see it too
    rst_n = 1'b1;
    #0.5ns rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Plain traffic on two lanes
    run_segments(Segments);
    $display("two lanes: %0d segments, worst latency %0d cycles from last word to last byte",
             originals, worst_latency);

    // Return lane lock, then registers
    while (!ret_locked) @(posedge clk);
    send_write(8'h11, 8'h02, 32'h0000_0100);
    expect_ack(8'h11, 8'h02, 8'h00);
    send_write(8'h12, 8'h03, 32'h0);
    expect_ack(8'h12, 8'h03, 8'h01);
    send_write(8'h13, 8'h15, 32'h0000_0001);
    expect_ack(8'h13, 8'h15, 8'h00);
    send_write(8'h14, 8'h04, 32'h0000_0010);
    expect_ack(8'h14, 8'h04, 8'h02);
    send_write(8'h15, 8'h15, 32'h0000_0003);
    expect_ack(8'h15, 8'h15, 8'h00);
    send_write(8'h16, 8'h04, 32'h0000_0010);
    expect_ack(8'h16, 8'h04, 8'h00);
    if (cfg.patch_new[5] != 8'h03 || cfg.switch_round != 16'h10 || cfg.retry_horizon != 16'h100)
    begin
      tb_error($sformatf("configuration not applied: %p", cfg));
    end
    send_write(8'h17, 8'h02, 32'h0000_FFFF);
    expect_ack(8'h17, 8'h02, 8'h00);

    // NAKs: one replay per number, later NAKs ignored
    begin
      int unsigned count_before;
      count_before = replays;
      send_nak((next_original - 3) % 128);
      send_nak((next_original - 3) % 128);
      send_nak((next_original + 5) % 128);
      send_nak((next_original - 1) % 128);
      expected_ignored += 2;
      repeat (400) @(posedge clk);
      tb_check(replays == count_before + 2, $sformatf(
               "%0d replays for two good NAKs", replays - count_before));
    end

    // One lane, then back to two
    send_lane(8'h01);
    repeat (600) @(posedge clk);
    gap_max = 60;
    run_segments(100);
    send_lane(8'h03);
    repeat (600) @(posedge clk);
    gap_max = 0;
    run_segments(150);
    $display("back to back: worst latency %0d cycles", worst_latency);

    // Proactive copies for every segment
    send_write(8'h18, 8'h02, 32'h0000_0000);
    expect_ack(8'h18, 8'h02, 8'h00);
    gap_max = 120;
    begin
      int unsigned count_before;
      count_before = replays;
      run_segments(40);
      tb_check(replays - count_before >= 30, $sformatf(
               "only %0d proactive copies for 40 segments", replays - count_before));
    end
    send_write(8'h19, 8'h02, 32'h0000_FFFF);
    expect_ack(8'h19, 8'h02, 8'h00);

    // Stale deadline references become DROP notices
    stale_strobe = 1'b1;
    gap_max = 10;
    begin
      int unsigned count_before;
      count_before = drops;
      run_segments(30);
      tb_check(drops - count_before == 30, $sformatf(
               "%0d DROP notices for 30 late segments", drops - count_before));
    end
    stale_strobe = 1'b0;

    directed_rules();

    // A message that fails its check is dropped, and the next one is taken
    if ($test$plusargs("bad_check")) begin
      send_bad_write(8'h1A, 8'h02, 32'h0000_0123);
      repeat (400) @(posedge clk);
      tb_check(
          acks.size() == 0 && cfg.retry_horizon == 16'hFFFF, $sformatf(
          "a WRITE with a bad check was taken: %0d acks, horizon %h", acks.size(), cfg.retry_horizon
          ));
      send_write(8'h1B, 8'h02, 32'h0000_FFFF);
      expect_ack(8'h1B, 8'h02, 8'h00);
    end

    repeat (5000) @(posedge clk);
    tb_check(statuses != 0, "no STATUS segment");
    $display("originals %0d drops %0d replays %0d statuses %0d last status %h", originals, drops,
             replays, statuses, last_status);
    tb_check(last_status == {16'(replays), 16'(expected_ignored), 16'(drops), 16'h000E}, $sformatf(
             "STATUS payload %h does not match drops %0d ignored %0d replays %0d",
             last_status,
             drops,
             expected_ignored,
             replays
             ));

    foreach (ModelCase1Delays[i]) model_case_1(ModelCase1Delays[i]);

    tb_finish();
  end

  initial begin
    #50ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
