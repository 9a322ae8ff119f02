// Send deadline at its edge: a new segment whose last byte, or a NAK
// retransmission or proactive copy whose first byte, leaves in the last
// allowed cycle or one cycle later, on one and two lanes, on idle lanes and
// behind a queued segment, with and without a marker in the way, and across
// a block start that changes the lane mask
`timescale 1ns / 1ps

module tb_txlink_deadline;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned DefaultDeadline = 311;
  localparam int unsigned FillerBytes = 78;
  localparam int unsigned TargetBytes = 40;
  localparam int unsigned Overhead = KSC_HEADER_BYTES + KSC_CRC_BYTES;
  localparam int unsigned BlockWords = 256;
  localparam int unsigned MarkerWords = 4;
  // Trials start in block 2, after the lane mask asked for at reset has applied
  localparam int unsigned FirstStart = 600;
  localparam int unsigned TrialCycles = 700;
  localparam int unsigned Placements = 6;

  typedef enum {
    KIND_NEW,
    KIND_NAK,
    KIND_COPY
  } kind_e;

  int unsigned deadline = DefaultDeadline;
  // Set by the mask-change cases: each trial then sends a LANE message for
  // the other mask just before the target is decided
  bit change_mask;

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
  logic lane_valid;
  ksc_lane_mask_t lane_mask;
  logic [1:0][7:0] phy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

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
      .lane_valid_i (lane_valid),
      .lane_mask_i  (lane_mask),
      .cfg_o        (),
      .active_mask_o(),
      .phy_o        (phy)
  );

  // ---------------------------------------------------------------------------
  // Lane monitor
  // ---------------------------------------------------------------------------

  typedef struct {
    int start;
    int start_lane;
    int finish;
    ksc_seg_header_t header;
  } seen_t;

  tb_segment_reader reader = new();
  bit aligned;
  int block_zero;
  int unsigned block_word;
  bit block_two_lane;
  int start_time;
  int start_lane;
  seen_t originals[int];
  seen_t replays[int];
  int replay_count[int];
  bit two_lane_of[int];

  function automatic void clear_monitor();
    aligned = 1'b0;
    block_word = 0;
    block_two_lane = 1'b1;
    reader.clear();
    originals.delete();
    replays.delete();
    replay_count.delete();
    two_lane_of.delete();
  endfunction

  function automatic int block_of(input int time_value);
    int offset;
    offset = time_value - block_zero;
    return offset >= 0 ? offset / int'(BlockWords) : -((-offset + BlockWords - 1) / BlockWords);
  endfunction

  // Lane mask of a block as its markers gave it
  function automatic bit two_lane_at(input int time_value);
    if (!two_lane_of.exists(block_of(time_value))) begin
      tb_error($sformatf("no marker seen for the block of cycle %0d", time_value));
      return 1'b1;
    end
    return two_lane_of[block_of(time_value)];
  endfunction

  // Lane format: words 0 to 3 of every block hold the marker
  function automatic bit marker_at(input int time_value);
    return ((time_value - block_zero) % BlockWords + BlockWords) % BlockWords < MarkerWords;
  endfunction

  function automatic bit marker_between(input int first, input int last);
    for (int t = first; t <= last; t++) if (marker_at(t)) return 1'b1;
    return 1'b0;
  endfunction

  // Cycle in which the last of total bytes leaves when the first leaves on
  // lane first_lane in cycle first, with the bytes back to back, each block
  // at the width its markers give
  function automatic int lane_end(input int first, input int first_lane, input int total);
    int t;
    int left;
    int lane;
    t = first;
    left = total;
    lane = first_lane;
    forever begin
      if (!marker_at(t)) begin
        left -= two_lane_at(t) ? 2 - lane : 1;
        lane = 0;
        if (left <= 0) return t;
      end
      t++;
    end
  endfunction

  task automatic parse_byte(input byte unsigned value, input int lane);
    seen_t seen;
    case (reader.push(
        value
    ))
      TB_READ_START: begin
        start_time = int'(now);
        start_lane = lane;
      end
      TB_READ_BAD_HEADER: tb_error($sformatf("header check failed: %h", reader.header()));
      TB_READ_DONE: begin
        seen.start = start_time;
        seen.start_lane = start_lane;
        seen.finish = int'(now);
        seen.header = reader.header();
        tb_check(reader.crc_ok(), $sformatf("CRC-32 failed on segment %0d", seen.header.seq));
        if (seen.header.kind != SEG_CONTROL) begin
          if (seen.header.replay) begin
            if (!replays.exists(seen.header.seq)) begin
              replays[seen.header.seq] = seen;
              replay_count[seen.header.seq] = 0;
            end
            replay_count[seen.header.seq]++;
          end else begin
            tb_check(!originals.exists(seen.header.seq), $sformatf(
                     "segment %0d sent twice as an original", seen.header.seq));
            originals[seen.header.seq] = seen;
          end
        end
      end
      default: begin
      end
    endcase
  endtask

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (!aligned && phy[0] == KSC_MARKER_SYNC && phy[1] == KSC_MARKER_SYNC) begin
        aligned = 1'b1;
        block_zero = int'(now);
        block_word = 0;
      end
      if (aligned) begin
        if (block_word == 1) begin
          // Marker byte 1: restart, then the lane mask of the block
          block_two_lane = phy[0][6:5] == 2'b11;
          two_lane_of[block_of(int'(now))] = block_two_lane;
        end
        if (block_word >= MarkerWords) begin
          parse_byte(phy[0], 0);
          if (block_two_lane) parse_byte(phy[1], 1);
        end
        block_word = (block_word + 1) % BlockWords;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int built_total[int];
  int built_reference[int];
  int unsigned built_count;

  task automatic wait_until(input int time_value);
    while (int'(now) < time_value) @(posedge clk);
  endtask

  // Words of one segment on consecutive accepted cycles, ready sampled at
  // the falling edge
  task automatic send_segment(input int unsigned payload, input int reference);
    ksc_tx_seg_desc_t desc;
    int unsigned words;
    int unsigned this_send;
    bit ready_seen;
    desc = '0;
    desc.kind = SEG_DATA;
    desc.coding = 3'd0;
    desc.patch = 4'(built_count);
    desc.distance = 4'd12;
    desc.round = 16'(built_count);
    desc.length = 7'(payload);
    desc.strobe_time = 16'(reference);
    built_total[built_count] = int'(payload + Overhead);
    built_reference[built_count] = reference;
    built_count++;
    words = (payload + 7) / 8;
    if (words == 0) words = 1;
    for (int unsigned w = 0; w < words; w++) begin
      int unsigned count;
      logic [63:0] data;
      count = (payload > 8 * (w + 1)) ? 8 : payload - 8 * w;
      if (payload == 0) count = 0;
      data  = {$urandom(), $urandom()};
      seg_valid <= 1'b1;
      seg.desc  <= desc;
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
    // Valid drops at the falling edge unless the next segment has begun
    this_send = built_count;
    fork
      begin
        @(negedge clk);
        if (built_count == this_send) seg_valid <= 1'b0;
      end
    join_none
  endtask

  task automatic write_register(input logic [7:0] address, input logic [31:0] data);
    wr_valid <= 1'b1;
    wr_tag   <= wr_tag + 1'b1;
    wr_addr  <= address;
    wr_data  <= data;
    @(posedge clk);
    wr_valid <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  task automatic send_lane(input ksc_lane_mask_t mask);
    lane_valid <= 1'b1;
    lane_mask  <= mask;
    @(posedge clk);
    lane_valid <= 1'b0;
  endtask

  task automatic inject_nak(input int unsigned seq);
    nak_valid <= 1'b1;
    nak_seq   <= KSC_SEQ_W'(seq);
    @(posedge clk);
    nak_valid <= 1'b0;
  endtask

  // The rule checked in every trial from the lane bytes alone. A new segment
  // (DATA, or the DROP in its place) takes the lanes from its first byte, so
  // its end follows from the bytes and markers from there on.
  function automatic void check_rule();
    foreach (originals[seq]) begin
      seen_t seen;
      int finish;
      seen = originals[seq];
      if (!built_total.exists(seq)) begin
        tb_error($sformatf("segment %0d was never built", seq));
        continue;
      end
      finish = lane_end(seen.start, seen.start_lane, built_total[seq]);
      if (seen.header.kind == SEG_DROP) begin
        tb_check(finish - built_reference[seq] >= int'(deadline), $sformatf(
                 "segment %0d dropped, though it would end %0d cycles after its reference",
                 seq,
                 finish - built_reference[seq]
                 ));
      end else begin
        tb_check(seen.finish == finish, $sformatf(
                 "segment %0d ended in cycle %0d, its bytes and markers give %0d",
                 seq,
                 seen.finish,
                 finish
                 ));
        tb_check(seen.finish - built_reference[seq] < int'(deadline), $sformatf(
                 "segment %0d ended %0d cycles after its reference",
                 seq,
                 seen.finish - built_reference[seq]
                 ));
      end
    end
    foreach (replays[seq]) begin
      tb_check(replays[seq].start - built_reference[seq] < int'(deadline), $sformatf(
               "replay of %0d started %0d cycles after its reference",
               seq,
               replays[seq].start - built_reference[seq]
               ));
      tb_check(replay_count[seq] == 1, $sformatf("segment %0d replayed %0d times", seq,
                                                 replay_count[seq]));
    end
  endfunction

  typedef struct {
    bit seen;
    bit drop;
    int start;
    int finish;
  } result_t;

  // Reset the build and forget every segment seen before
  task automatic restart();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_monitor();
    built_total.delete();
    built_reference.delete();
    built_count = 0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // One trial from reset. The target is the segment whose reference is
  // chosen: its original for KIND_NEW, its replay otherwise.
  task automatic trial(input kind_e kind, input bit two_lane, input bit behind, input int start,
                       input int reference, output result_t result);
    int unsigned target;

    restart();

    write_register(KSC_TX_REG_SEND_DEADLINE, deadline);
    write_register(KSC_TX_REG_RETRY_HORIZON, kind == KIND_COPY ? 32'd0 : 32'hFFFF);
    if (!two_lane) begin
      lane_valid <= 1'b1;
      lane_mask  <= 2'b01;
      @(posedge clk);
      lane_valid <= 1'b0;
    end

    if (change_mask && kind != KIND_NAK) begin
      wait_until(start - 1);
      send_lane(two_lane ? 2'b01 : 2'b11);
    end
    wait_until(start);
    target = 0;
    case (kind)
      KIND_NEW: begin
        if (behind) begin
          send_segment(FillerBytes, start);
          target = 1;
        end
        send_segment(TargetBytes, reference);
      end
      KIND_NAK: begin
        send_segment(TargetBytes, reference);
        if (change_mask) begin
          wait_until(start + 120);
          send_lane(two_lane ? 2'b01 : 2'b11);
        end
        wait_until(start + 150);
        if (behind) begin
          send_segment(FillerBytes, start + 150);
          wait_until(start + 170);
        end
        inject_nak(0);
      end
      default: begin
        send_segment(TargetBytes, reference);
        if (behind) send_segment(FillerBytes, start);
      end
    endcase
    wait_until(start + TrialCycles);

    check_rule();
    result = '{default: 0};
    if (kind == KIND_NEW) begin
      if (originals.exists(target)) begin
        result.seen = 1'b1;
        result.drop = originals[target].header.kind == SEG_DROP;
        result.start = originals[target].start;
        result.finish = originals[target].finish;
      end
    end else if (replays.exists(target)) begin
      result.seen = 1'b1;
      result.start = replays[target].start;
      result.finish = replays[target].finish;
    end
    tb_check(result.seen || kind != KIND_NEW, $sformatf("segment %0d never went out", target));
  endtask

  // Random traffic with references near the deadline: segments of any length
  // at random gaps, NAKs of earlier numbers and copies, each trial on one or
  // two lanes. Slots that come within two cycles of the edge are counted.
  // With lane_changes, LANE messages for a random mask come between the
  // segments, each after a pause in which every earlier limit has passed, so
  // no segment is decided before a message that changes its blocks.
  int near_edge;
  int crossing_edge;
  bit lane_changes;
  bit quiet;

  // A segment whose span holds a block start that changed the mask
  function automatic bit crosses_change(input int first, input int last);
    for (int t = first + 1; t <= last; t++) begin
      if (block_position(t) == 0 && two_lane_at(t) != two_lane_at(t - 1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic random_trial(input bit two_lane, input int unsigned segments);
    int unsigned horizon;
    int last_build;
    bit two_now;
    restart();

    horizon = $urandom_range(0, 3) == 0 ? 32'hFFFF : $urandom_range(0, 250);
    write_register(KSC_TX_REG_SEND_DEADLINE, deadline);
    write_register(KSC_TX_REG_RETRY_HORIZON, horizon);
    if (!two_lane) begin
      lane_valid <= 1'b1;
      lane_mask  <= 2'b01;
      @(posedge clk);
      lane_valid <= 1'b0;
    end
    wait_until(FirstStart - 300);

    // NAKs of the last few numbers at random cycles, beside the segments
    fork
      begin
        tb_seed_process(2 + built_count);
        while (built_count < segments) begin
          repeat ($urandom_range(1, 40)) @(posedge clk);
          if (built_count > 2 && !quiet) begin
            inject_nak($urandom_range(built_count - 3, built_count - 1));
          end
        end
      end
    join_none

    two_now = two_lane;
    quiet = 1'b0;
    last_build = int'(now);
    for (int unsigned i = 0; i < segments; i++) begin
      int unsigned payload;
      int slack;
      if (lane_changes && $urandom_range(0, 11) == 0) begin
        quiet = 1'b1;
        wait_until(last_build + 210);
        two_now = $urandom_range(0, 1);
        send_lane(two_now ? 2'b11 : 2'b01);
        repeat ($urandom_range(0, 255)) @(posedge clk);
        quiet = 1'b0;
      end
      payload = $urandom_range(0, 3) == 0 ? $urandom_range(0, 8) : $urandom_range(0, FillerBytes);
      // Time left from the build to the deadline, so that the end lands on
      // either side of it
      slack = $urandom_range(8, two_now ? 110 : 200);
      send_segment(payload, int'(now) + slack - int'(deadline));
      last_build = int'(now);
      repeat ($urandom_range(0, 3) == 0 ? $urandom_range(0, 60) : 0) @(posedge clk);
    end
    repeat (800) @(posedge clk);

    check_rule();
    foreach (originals[seq]) begin
      int distance;
      distance = lane_end(originals[seq].start, originals[seq].start_lane, built_total[seq]) -
          built_reference[seq] - int'(deadline);
      if (distance >= -3 && distance <= 1) begin
        near_edge++;
        if (crosses_change(originals[seq].start,
                           distance + built_reference[seq] + int'(deadline))) begin
          crossing_edge++;
        end
      end
    end
  endtask

  function automatic string describe(input kind_e kind, input bit two_lane, input bit behind,
                                     input bit marker);
    string name;
    case (kind)
      KIND_NEW: name = "new segment";
      KIND_NAK: name = "retransmission";
      default:  name = "copy";
    endcase
    return $sformatf("%s, %0d lane%s, %s, %s%s", name, two_lane ? 2 : 1, two_lane ? "s" : "",
                     behind ? "behind a segment" : "idle lanes",
                     marker ? "marker in the way" : "no marker",
                     change_mask ? ", mask changed there" : "");
  endfunction

  function automatic int block_position(input int time_value);
    return ((time_value - block_zero) % BlockWords + BlockWords) % BlockWords;
  endfunction

  // Calibrates a trial with a reference far from the deadline and moves its
  // start until the target lies where the case wants it. Without a marker the
  // target and the 110 cycles before it stay clear of markers, and a new
  // segment's span too. With one, a new segment has a marker inside its span,
  // and a replay's first byte, which would leave in one of a marker's words,
  // is pushed back by that marker on its way to the lanes.
  task automatic place(input kind_e kind, input bit two_lane, input bit behind, input bit marker,
                       input int clear_delay, output int start, output result_t found);
    int offset;
    bit placed;
    start  = FirstStart;
    placed = 1'b0;
    for (int attempt = 0; attempt < Placements && !placed; attempt++) begin
      if (marker && kind != KIND_NEW) begin
        offset = (((2 + attempt) % MarkerWords) - block_position(FirstStart + clear_delay)) % int'(BlockWords);
        start = FirstStart + (offset + BlockWords) % BlockWords;
      end
      trial(kind, two_lane, behind, start, start, found);
      if (!found.seen || found.drop) break;
      if (!marker) begin
        placed = !marker_between(found.start - 110, kind == KIND_NEW ? found.finish : found.start);
        offset = 150;
      end else if (kind == KIND_NEW) begin
        placed = marker_between(found.start, found.finish) && !marker_between(
            found.start - 20, found.start) && (!change_mask || crosses_change(
            found.start, found.finish));
        offset = BlockWords - 15;
      end else begin
        placed = found.start - start > clear_delay &&
            marker_between(found.start - 6, found.start - 1) &&
            (!change_mask || crosses_change(found.start - 6, found.start));
      end
      if (!placed && !(marker && kind != KIND_NEW)) begin
        offset = ((offset - block_position(found.start)) % int'(BlockWords) + BlockWords) % BlockWords;
        start += (offset == 0) ? 1 : offset;
      end
    end
    tb_check(placed && found.seen && !found.drop, $sformatf("%s: case not set up (start %0d)",
                                                            describe(
                                                                kind, two_lane, behind, marker),
                                                            start));
  endtask

  // The target at the last allowed cycle goes out, and one cycle later it is
  // dropped (a new segment's DROP takes its first cycle) or not replayed
  task automatic edge_case(input kind_e kind, input bit two_lane, input bit behind,
                           input bit marker, inout int clear_delay);
    int start;
    int edge_time;
    result_t found;
    result_t result;
    string name;

    name = describe(kind, two_lane, behind, marker);
    place(kind, two_lane, behind, marker, clear_delay, start, found);
    if (!marker) clear_delay = found.start - start;
    edge_time = (kind == KIND_NEW) ? found.finish : found.start;

    trial(kind, two_lane, behind, start, edge_time - int'(deadline) + 1, result);
    if (kind == KIND_NEW) begin
      tb_check(result.seen && !result.drop && result.finish == edge_time, $sformatf(
               "%s ending %0d cycles after its reference: %s", name, deadline - 1,
               result.drop ? "DROP sent" : "not sent as placed"));
    end else begin
      tb_check(result.seen && result.start == edge_time, $sformatf(
               "%s starting %0d cycles after its reference: %s", name, deadline - 1,
               result.seen ? "not sent as placed" : "not sent"));
    end

    trial(kind, two_lane, behind, start, edge_time - int'(deadline), result);
    if (kind == KIND_NEW) begin
      tb_check(result.seen && result.drop && result.start == found.start, $sformatf(
               "%s ending %0d cycles after its reference: %s", name, deadline,
               result.drop ? "DROP not in its place" : "sent"));
    end else begin
      tb_check(!result.seen, $sformatf("%s starting %0d cycles after its reference: sent", name,
                                       deadline));
    end
    $display("%s: edge in cycle %0d, block word %0d", name, edge_time, block_position(edge_time));
  endtask

  // Eight 87-byte segments with one reference, and a LANE message for the
  // other mask 3 cycles after the block start before. The reference sweeps
  // over the block so that segments decided before the change cross it.
  task automatic burst_trial(input bit two_lane, input int offset, inout int drops,
                             inout int crossing, inout int crossing_near);
    int previous_start;
    int reference;
    restart();

    write_register(KSC_TX_REG_SEND_DEADLINE, deadline);
    write_register(KSC_TX_REG_RETRY_HORIZON, 32'hFFFF);
    if (!two_lane) send_lane(2'b01);
    wait (aligned);
    previous_start = block_zero + 2 * int'(BlockWords);
    wait_until(previous_start + 3);
    send_lane(two_lane ? 2'b01 : 2'b11);
    reference = previous_start + offset;
    wait_until(reference);
    for (int unsigned i = 0; i < 8; i++) send_segment(FillerBytes, reference);
    wait_until(previous_start + 3 * int'(BlockWords));

    check_rule();
    tb_check(originals.num() == 8, $sformatf("offset %0d: %0d of 8 segments seen", offset,
                                             originals.num()));
    foreach (originals[seq]) begin
      int finish;
      int distance;
      finish = lane_end(originals[seq].start, originals[seq].start_lane, built_total[seq]);
      distance = finish - reference - int'(deadline);
      if (originals[seq].header.kind == SEG_DROP) drops++;
      if (crosses_change(originals[seq].start, finish)) begin
        crossing++;
        if (distance >= -3 && distance <= 1) crossing_near++;
      end
    end
  endtask

  initial begin
    int clear_delay;
    int unsigned trials;
    int drops;
    int crossing;
    int crossing_near;
    bit lane_cases;
    rst_n = 1'b0;
    seg_valid = 1'b0;
    seg = '0;
    nak_valid = 1'b0;
    nak_seq = '0;
    wr_valid = 1'b0;
    wr_tag = '0;
    wr_addr = '0;
    wr_data = '0;
    lane_valid = 1'b0;
    lane_mask = 2'b11;
    built_count = 0;
    clear_monitor();
    repeat (5) @(posedge clk);

    if ($value$plusargs("random=%d", trials)) begin
      tb_seed_process(1);
      near_edge = 0;
      crossing_edge = 0;
      lane_changes = $test$plusargs("lane_changes");
      for (int unsigned t = 0; t < trials; t++) random_trial($urandom_range(0, 1), 60);
      $display("random: %0d trials, %0d new segments within 3 cycles before or 1 after the edge",
               trials, near_edge);
      if (lane_changes) begin
        $display("random: %0d of them across a block start that changed the mask", crossing_edge);
        tb_check(crossing_edge > 0, "no segment near the edge across a mask change");
      end
      tb_finish();
    end

    // The report-shaped burst at SEND_DEADLINE = 255, from two lanes to one
    // and back
    if ($test$plusargs("burst")) begin
      deadline = 255;
      for (int lanes = 2; lanes >= 1; lanes--) begin
        drops = 0;
        crossing = 0;
        crossing_near = 0;
        for (int offset = 4; offset < int'(BlockWords); offset++) begin
          burst_trial(lanes == 2, offset, drops, crossing, crossing_near);
        end
        // Near the edge: within 3 cycles before it or 1 after
        $display("burst from %0d lane(s): %0d drops, %0d across the change, %0d near the edge",
                 lanes, drops, crossing, crossing_near);
        tb_check(drops > 0 && crossing_near > 0,
                 "burst: no drop, or no segment near the edge across the change");
      end
      tb_finish();
    end

    // With +lane, the lanes' mask changes at the marker in the way. The
    // replays' placement there takes its delay from the case without one.
    lane_cases = $test$plusargs("lane");

    for (int kind = KIND_NEW; kind <= KIND_COPY; kind++) begin
      for (int lanes = 1; lanes <= 2; lanes++) begin
        for (int behind = 0; behind <= 1; behind++) begin
          clear_delay = 0;
          for (int marker = 0; marker <= 1; marker++) begin
            change_mask = lane_cases && marker != 0;
            edge_case(kind_e'(kind), lanes == 2, behind != 0, marker != 0, clear_delay);
          end
        end
      end
    end

    tb_finish();
  end

  initial begin
    #5ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
