// Transmit build end to end: measurement rounds in, link bytes decoded back to defect sets
`timescale 1ns / 1ps

module tb_txlink_top;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Patches = 16;
  localparam int unsigned Distance = 12;
  localparam int unsigned Stabilizers = 624;
  localparam int unsigned Beats = 10;
  localparam int unsigned IndexWidth = 10;
  localparam int unsigned Period = 360;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;

  // The testbench drives its own reset, which it pulses in mid-traffic with
  // nonblocking writes at clock edges
  tb_ksc_clock u_clock (
      .clk_o (clk),
      .rst_no()
  );
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic round_strobe;
  logic s_valid;
  logic s_ready;
  logic [63:0] s_data;
  logic s_last;
  ksc_ingest_user_t s_user;
  logic [1:0][7:0] phy;
  logic [7:0] ret_data;
  logic ret_valid;

  ksc_tx_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .round_strobe_i (round_strobe),
      .s_axis_tvalid_i(s_valid),
      .s_axis_tready_o(s_ready),
      .s_axis_tdata_i (s_data),
      .s_axis_tlast_i (s_last),
      .s_axis_tuser_i (s_user),
      .phy_tx_data_o  (phy),
      .ret_rx_data_i  (ret_data),
      .ret_rx_valid_i (ret_valid)
  );

  // ---------------------------------------------------------------------------
  // Return lane
  // ---------------------------------------------------------------------------

  byte unsigned return_queue[$];
  int unsigned  return_word;

  task automatic send_write(input byte unsigned tag, input byte unsigned address,
                            input logic [31:0] data);
    byte unsigned message[$];
    message = '{8'h02, tag, address, data[7:0], data[15:8], data[23:16], data[31:24]};
    message.push_back(ref_crc8(message));
    foreach (message[i]) return_queue.push_back(message[i]);
  endtask

  // The far end is not reset with the transmitter
  logic far_rst_n;

  always @(posedge clk or negedge far_rst_n) begin
    if (!far_rst_n) begin
      ret_data <= 8'hFF;
      ret_valid <= 1'b0;
      return_word <= 0;
    end else begin
      byte unsigned marker[$];
      ret_valid <= 1'b1;
      marker = '{8'hF6, 8'h20, 8'h00};
      marker.push_back(ref_crc8(marker));
      if (return_word < 4) ret_data <= marker[return_word];
      else if (return_queue.size() != 0) ret_data <= return_queue.pop_front();
      else ret_data <= 8'hFF;
      return_word <= (return_word + 1) % 256;
    end
  end

  // ---------------------------------------------------------------------------
  // Measurement source: results flip with a set probability each round
  // ---------------------------------------------------------------------------

  logic [Patches-1:0][Beats*64-1:0] results;
  int unsigned flip_per_mille;
  int unsigned expected[int unsigned][$];  // key patch * 65536 + round: defect indices
  longint unsigned last_beat[int unsigned];
  int unsigned rounds_sent;
  logic [Patches-1:0] fresh;
  int unsigned reset_round;

  task automatic send_round(input int unsigned round);
    round_strobe <= 1'b1;
    @(posedge clk);
    round_strobe <= 1'b0;
    for (int p = 0; p < Patches; p++) begin
      logic [Beats*64-1:0] previous;
      int unsigned key;
      previous = fresh[p] ? '0 : results[p];
      fresh[p] = 1'b0;
      for (int i = 0; i < Stabilizers; i++) begin
        if ($urandom_range(0, 999) < flip_per_mille) results[p][i] = ~results[p][i];
      end
      key = p * 65536 + round;
      expected[key] = {};
      for (int i = 0; i < Stabilizers; i++) begin
        if (results[p][i] != previous[i]) expected[key].push_back(i);
      end
      // Every stream signal gets one nonblocking write per time step. Verilator
      // keeps the first of two writes to a variable in one step, so clearing
      // TVALID after a TLAST beat would drop the next patch's first beat.
      for (int b = 0; b < Beats; b++) begin
        s_valid <= 1'b1;
        s_data  <= results[p][64*b+:64];
        s_last  <= (b == Beats - 1);
        s_user  <= '{erasure: 1'b0, patch: 4'(p), round: 16'(round)};
        @(posedge clk);
        while (!s_ready) @(posedge clk);
      end
    end
    s_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Link monitor and payload decoder
  // ---------------------------------------------------------------------------

  bit aligned;
  int unsigned blocks_seen;
  int unsigned block_word;
  logic [1:0] block_mask;
  tb_segment_reader segments = new();
  int unsigned next_seq;
  int unsigned data_segments;
  int unsigned other_segments;
  longint unsigned worst_latency;
  longint unsigned latency_sum;
  int unsigned latency_count;
  int unsigned rounds_seen[int unsigned];
  longint unsigned coded[int unsigned];
  longint unsigned worst_framing;
  longint unsigned framing_sum;

  // Latency counts the cycles from the one in which the last beat of a patch
  // round is transferred to the one in which its segment's last byte is on
  // the lane. Both monitors read the cycle count at the edge that samples them.
  always @(posedge clk) begin
    if (rst_n === 1'b1 && s_valid && s_ready && s_last) begin
      last_beat[s_user.patch*65536+s_user.round] = cycle;
    end
  end

  // Coder output, for the share of the latency spent in the framer and lanes
  always @(posedge clk) begin
    if (u_dut.seg_valid && u_dut.seg_ready && u_dut.seg.last) begin
      coded[u_dut.seg.desc.patch*65536+u_dut.seg.desc.round] = cycle;
    end
  end

  function automatic bit stream_bit(input byte unsigned payload[$], input int unsigned k);
    return payload[k/8][k%8];
  endfunction

  function automatic void decode(input logic [39:0] header, input byte unsigned payload[$],
                                 output int unsigned defects[$]);
    int unsigned bits;
    int unsigned coding;
    bits = payload.size() * 8;
    coding = header[37:35];
    defects = {};
    if (coding == 0) begin
      for (int i = 0; i < Stabilizers; i++) if (stream_bit(payload, i)) defects.push_back(i);
    end else if (coding == 1) begin
      int unsigned k;
      k = 0;
      while (k + IndexWidth <= bits) begin
        int unsigned value;
        value = 0;
        for (int j = 0; j < IndexWidth; j++) value |= stream_bit(payload, k + j) << j;
        if (defects.size() != 0 && value <= defects[$]) break;
        defects.push_back(value);
        k += IndexWidth;
      end
    end else begin
      int unsigned k;
      int unsigned rice;
      int unsigned position;
      rice = coding;
      k = 0;
      position = 0;
      forever begin
        int unsigned quotient;
        int unsigned gap;
        quotient = 0;
        while (k < bits && stream_bit(
            payload, k
        )) begin
          quotient++;
          k++;
        end
        if (k >= bits) break;
        k++;
        if (k + rice > bits) break;
        gap = quotient << rice;
        for (int j = 0; j < rice; j++) gap |= stream_bit(payload, k + j) << j;
        k += rice;
        position += gap;
        defects.push_back(position);
        position++;
      end
    end
  endfunction

  task automatic segment_done();
    logic [39:0] header;
    byte unsigned payload[$];
    header = segments.header();
    tb_check(segments.crc_ok(), $sformatf("CRC-32 failed on %h", header));
    payload = segments.payload();
    if (header[39:38] == 2'd3) begin
      other_segments++;
      return;
    end
    tb_check(header[20:14] == 7'(next_seq), $sformatf(
             "sequence %0d, expected %0d", header[20:14], next_seq % 128));
    next_seq++;
    if (header[39:38] != 2'd0) begin
      tb_error($sformatf("unexpected segment kind in %h", header));
      other_segments++;
      return;
    end
    data_segments++;
    begin
      int unsigned patch;
      int unsigned round;
      int unsigned key;
      int unsigned defects[$];
      patch = header[32:29];
      round = rounds_sent - 1;
      // Extend the 4-bit round to the latest round sent with those low bits
      while (round[3:0] != header[24:21]) round--;
      key = patch * 65536 + round;
      if (!expected.exists(key)) begin
        tb_error($sformatf(
                 "segment %h names patch %0d round %0d, which was not sent", header, patch, round));
        return;
      end
      tb_check(!rounds_seen.exists(key), $sformatf("patch %0d round %0d arrived twice", patch, round
               ));
      rounds_seen[key] = 1;
      tb_check(header[28:25] == 4'(Distance) && header[33] == (round == reset_round), $sformatf(
               "header %h: distance or reset flag wrong for round %0d", header, round));
      decode(header, payload, defects);
      tb_check(defects == expected[key], $sformatf(
               "patch %0d round %0d coding %0d: decoded %p, expected %p",
               patch,
               round,
               header[37:35],
               defects,
               expected[key]
               ));
      if (last_beat.exists(key)) begin
        longint unsigned latency;
        latency = cycle - last_beat[key];
        latency_sum += latency;
        latency_count++;
        if (latency > worst_latency) worst_latency = latency;
      end
      if (coded.exists(key)) begin
        longint unsigned framing;
        framing = cycle - coded[key];
        framing_sum += framing;
        if (framing > worst_framing) worst_framing = framing;
      end
    end
  endtask

  task automatic parse_byte(input byte unsigned value);
    case (segments.push(
        value
    ))
      TB_READ_BAD_HEADER: tb_error($sformatf("header check failed: %h", segments.header()));
      TB_READ_DONE: segment_done();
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
        if (block_word == 1) begin
          block_mask = phy[0][6:5];
          tb_check(phy[0][7] == (blocks_seen < 8), $sformatf(
                   "restart flag %0d in block %0d after reset", phy[0][7], blocks_seen));
          blocks_seen++;
        end
        if (block_word >= 4) begin
          if (block_mask == 2'b11) begin
            parse_byte(phy[0]);
            parse_byte(phy[1]);
          end else begin
            parse_byte(phy[block_mask[0]?0 : 1]);
          end
        end
        block_word = (block_word + 1) % 256;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic run_rounds(input int unsigned count);
    for (int r = 0; r < count; r++) begin
      longint unsigned start;
      start = cycle;
      rounds_sent++;
      send_round(rounds_sent - 1);
      while (cycle < start + Period) @(posedge clk);
    end
    repeat (2000) @(posedge clk);
  endtask

  task automatic configure();
    while (!u_dut.ret_locked) @(posedge clk);
    for (int p = 0; p < Patches; p++) send_write(8'(p), 8'(8'h10 + p), 32'(1 | (Distance << 1)));
    send_write(8'h40, 8'h04, 32'h0);
    send_write(8'h41, 8'h00, 32'h1);
    repeat (400) @(posedge clk);
    fresh = '1;
    reset_round = rounds_sent;
  endtask

  // A reset of the transmitter in mid-round: no transfer and idle lanes while
  // it is held and during the two synchronizer cycles
  task automatic reset_in_traffic();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (12) begin
      @(posedge clk);
      #0.1ns;
      tb_check(s_ready === 1'b0 && phy === 16'hFFFF, $sformatf(
               "in reset: tready %b lanes %h", s_ready, phy));
    end
    rst_n <= 1'b1;
    aligned = 1'b0;
    segments.clear();
    blocks_seen = 0;
    next_seq = 0;
    for (int c = 0; c < 2; c++) begin
      if (c != 0) @(posedge clk);
      #0.1ns;
      tb_check(s_ready === 1'b0 && phy === 16'hFFFF, $sformatf(
               "in the synchronizer cycles: tready %b lanes %h", s_ready, phy));
    end
  endtask

  initial begin
    blocks_seen = 0;
    fresh = '0;
    reset_round = 0;
    far_rst_n = 1'b0;
    #1ns far_rst_n = 1'b1;
  end

  initial begin
    tb_seed_process(0);
    round_strobe = 1'b0;
    s_valid = 1'b0;
    s_data = '0;
    s_last = 1'b0;
    s_user = '0;
    results = '0;
    rounds_sent = 0;
    next_seq = 0;
    worst_latency = 0;
    latency_sum = 0;
    latency_count = 0;
    worst_framing = 0;
    framing_sum = 0;
`ifdef VERILATOR
    // Two-state flops start at zero, so the synchronized reset has to rise
    // before it can fall and reset the flops behind it
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #0.1ns rst_n = 1'b0;
`else
    rst_n = 1'b0;
`endif
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Every patch at distance 25, configured through the return lane
    configure();

    flip_per_mille = 10;
    run_rounds(20);
    $display("1%% density: %0d DATA segments, %0d others", data_segments, other_segments);
    $display(
        "1%% density, two lanes: last beat to last byte on the lane: worst %0d, mean %0.1f cycles over %0d patch rounds",
        worst_latency, latency_count != 0 ? real'(latency_sum) / latency_count : 0.0,
        latency_count);
    $display(
        "1%% density, two lanes: last coder word to last byte on the lane: worst %0d, mean %0.1f cycles",
        worst_framing, latency_count != 0 ? real'(framing_sum) / latency_count : 0.0);

    flip_per_mille = 40;
    worst_framing = 0;
    worst_latency = 0;
    latency_sum = 0;
    latency_count = 0;
    run_rounds(20);
    $display("4%% density: %0d DATA segments, worst latency %0d cycles", data_segments,
             worst_latency);

    tb_check(data_segments == Patches * rounds_sent, $sformatf(
             "%0d DATA segments for %0d patch rounds", data_segments, Patches * rounds_sent));

    // Reset in mid-round, then the link starts again from sequence 0
    fork
      run_rounds(2);
      begin
        repeat (Period + 90) @(posedge clk);
        reset_in_traffic();
      end
    join
    configure();
    begin
      int unsigned data_before;
      int unsigned rounds_before;
      data_before = data_segments;
      rounds_before = rounds_sent;
      flip_per_mille = 10;
      run_rounds(5);
      tb_check(data_segments - data_before == Patches * (rounds_sent - rounds_before), $sformatf(
               "after reset: %0d DATA segments for %0d patch rounds",
               data_segments - data_before,
               Patches * (rounds_sent - rounds_before)
               ));
      $display("after reset: %0d DATA segments", data_segments - data_before);
    end
    tb_finish();
  end

  initial begin
    #20ms;
    tb_error("time-out");
    tb_finish();
  end

endmodule
