// Return-lane transmitter against a byte-level deframer, and the lane aligner on the same stream
module tb_rxlink_return;
  import ksc_pkg::*;
  import tb_ksc_common_pkg::*;

  localparam int unsigned Blocks = 40;
  localparam int unsigned BitOffset = 5;

  logic clk;
  logic rst_n;
  int unsigned error_count;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic nak_valid;
  logic nak_ready;
  logic [6:0] nak_seq;
  logic fwd_valid;
  logic fwd_ready;
  logic [7:0] fwd_tag;
  logic [7:0] fwd_addr;
  logic [31:0] fwd_data;
  logic [1:0] lane_up;
  logic [1:0] lane_allow;
  logic [1:0] mask_seen;
  logic [7:0] ret_data;

  ksc_rx_return_tx u_return (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .nak_valid_i  (nak_valid),
      .nak_ready_o  (nak_ready),
      .nak_seq_i    (nak_seq),
      .fwd_valid_i  (fwd_valid),
      .fwd_ready_o  (fwd_ready),
      .fwd_tag_i    (fwd_tag),
      .fwd_addr_i   (fwd_addr),
      .fwd_data_i   (fwd_data),
      .lane_up_i    (lane_up),
      .lane_allow_i (lane_allow),
      .mask_seen_i  (mask_seen),
      .ret_tx_data_o(ret_data)
  );

  // The aligner sees the stream shifted by a few bits
  logic [7:0] previous;
  logic [7:0] shifted;
  logic align_valid;
  logic [7:0] align_data;
  logic align_block_start;
  ksc_marker_t align_marker;
  logic align_good;
  logic align_locked;
  logic align_lock_next;
  logic [7:0] align_position;

  always @(posedge clk) previous <= ret_data;
  assign shifted = 8'({ret_data, previous} >> BitOffset);

  ksc_lane_align u_align (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .data_i          (shifted),
      .phy_valid_i     (1'b1),
      .bad_markers_i   (4'd3),
      .good_markers_i  (4'd2),
      .invalid_cycles_i(8'd64),
      .valid_o         (align_valid),
      .data_o          (align_data),
      .block_start_o   (align_block_start),
      .marker_o        (align_marker),
      .marker_good_o   (align_good),
      .locked_o        (align_locked),
      .lock_next_o     (align_lock_next),
      .position_o      (align_position)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  logic [6:0] sent_nak[$];
  logic [47:0] sent_write[$];
  int unsigned lane_phase;

  initial begin
    tb_seed_process(1);
    forever @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        nak_valid <= 1'b0;
        nak_seq   <= '0;
        fwd_valid <= 1'b0;
        fwd_tag   <= '0;
        fwd_addr  <= '0;
        fwd_data  <= '0;
      end else begin
        if (nak_valid && nak_ready) sent_nak.push_back(nak_seq);
        if (fwd_valid && fwd_ready) sent_write.push_back({fwd_tag, fwd_addr, fwd_data});
        if (!nak_valid || nak_ready) begin
          nak_valid <= ($urandom_range(0, 99) < 4);
          nak_seq   <= 7'($urandom);
        end
        if (!fwd_valid || fwd_ready) begin
          fwd_valid <= ($urandom_range(0, 99) < 2);
          fwd_tag   <= 8'($urandom);
          fwd_addr  <= 8'($urandom);
          fwd_data  <= $urandom;
        end
        if (fwd_valid && fwd_ready && nak_valid) begin
          $error("WRITE taken while a NAK waits");
          error_count++;
        end
      end
    end
  end

  // Lane state changes only at block starts, in phases of several blocks
  always_comb begin
    unique case (lane_phase % 5)
      0: {lane_up, lane_allow, mask_seen} = {2'b11, 2'b11, 2'b11};
      1: {lane_up, lane_allow, mask_seen} = {2'b01, 2'b11, 2'b11};
      2: {lane_up, lane_allow, mask_seen} = {2'b11, 2'b10, 2'b01};
      3: {lane_up, lane_allow, mask_seen} = {2'b00, 2'b11, 2'b11};
      default: {lane_up, lane_allow, mask_seen} = {2'b11, 2'b11, 2'b01};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Deframer
  // ---------------------------------------------------------------------------

  int unsigned position;
  int unsigned block;
  byte unsigned marker[$];
  byte unsigned message[$];
  int unsigned message_length;
  int unsigned lane_messages;
  logic [1:0] lane_mask_sent;
  int unsigned naks_seen;
  int unsigned writes_seen;
  byte unsigned logical[$];

  function automatic int unsigned length_of(input byte unsigned kind);
    if (kind == MSG_NAK) return KSC_NAK_BYTES;
    if (kind == MSG_WRITE) return KSC_WRITE_BYTES;
    if (kind == MSG_LANE) return KSC_LANE_MSG_BYTES;
    return 0;
  endfunction

  task automatic end_of_block();
    logic [1:0] wanted;
    bit needed;
    wanted = lane_up & lane_allow;
    needed = (lane_up != 0) && (wanted != 0) && (wanted != mask_seen);
    if (needed && (lane_messages == 0 || lane_mask_sent != wanted)) begin
      $error("block %0d: no LANE message with mask %b", block, wanted);
      error_count++;
    end
    if (!needed && lane_messages != 0) begin
      $error("block %0d: LANE message sent while not needed", block);
      error_count++;
    end
  endtask

  task automatic take_message();
    byte unsigned body[$];
    body = message[0:message.size()-2];
    if (ref_crc8(body) != message[message.size()-1]) begin
      $error("message %p with a bad check", message);
      error_count++;
    end
    if (message[0] == MSG_NAK) begin
      naks_seen++;
      if (sent_nak.size() == 0 || message[1] != 8'(sent_nak[0])) begin
        $error("NAK %0h not expected", message[1]);
        error_count++;
      end
      if (sent_nak.size() != 0) void'(sent_nak.pop_front());
    end else if (message[0] == MSG_WRITE) begin
      logic [47:0] want;
      writes_seen++;
      want = (sent_write.size() != 0) ? sent_write.pop_front() : '0;
      if ({message[1], message[2], message[6], message[5], message[4], message[3]} != want) begin
        $error("WRITE %p, expected %h", message, want);
        error_count++;
      end
    end else begin
      lane_messages++;
      lane_mask_sent = 2'(message[1]);
    end
  endtask

  // The first sample after reset is still the reset value of the output register
  bit started;

  always @(posedge clk) begin
    if (rst_n && !started) begin
      started = 1'b1;
    end else if (rst_n) begin
      byte unsigned value;
      value = ret_data;
      if (position < 4) begin
        marker.push_back(value);
        if (position == 3) begin
          logic [9:0] pointer;
          logic [9:0] want;
          byte unsigned head[$];
          head = marker[0:2];
          pointer = {marker[1][1:0], marker[2]};
          want = (message.size() == 0) ? 10'd0 : 10'(message_length - message.size());
          if (marker[0] != 8'hF6 || ref_crc8(
                  head
              ) != marker[3] || marker[1][6:0] != {2'b01, 1'b0, 2'b00, pointer[9:8]} ||
                  marker[1][7] != (block < KSC_RESTART_BLOCKS) || pointer != want) begin
            $error("block %0d: marker %p, pointer expected %0d", block, marker, want);
            error_count++;
          end
          marker.delete();
        end
      end else begin
        logical.push_back(value);
        if (message.size() == 0) begin
          if (value != 8'hFF) begin
            if (length_of(value) == 0) begin
              $error("unknown message type %0h", value);
              error_count++;
            end else begin
              message.push_back(value);
              message_length = length_of(value);
            end
          end
        end else begin
          message.push_back(value);
          if (message.size() == message_length) begin
            take_message();
            message.delete();
          end
        end
      end
      if (position == 255) begin
        end_of_block();
        lane_messages = 0;
        block++;
        lane_phase = block / 3;
      end
      position = (position + 1) % 256;
    end
  end

  // Aligned bytes of the locked aligner must be the logical bytes, in order
  int unsigned aligned_checked;
  int aligned_start;
  byte unsigned aligned[$];

  always @(posedge clk) begin
    if (rst_n && align_valid) aligned.push_back(align_data);
    if (rst_n && align_block_start && !align_good) begin
      $error("aligner reports a bad marker on a clean stream");
      error_count++;
    end
  end

  // The aligner starts with the first block after it locked. Its first bytes
  // can all be idle, which also match earlier idle runs of the logical stream,
  // so we take the start that matches the longest run of aligned bytes.
  task automatic check_aligned();
    int unsigned best;
    aligned_start = -1;
    best = 0;
    for (int i = 0; i < logical.size() && best < aligned.size(); i++) begin
      int unsigned run;
      run = 0;
      while (run < aligned.size() && i + run < logical.size() &&
             logical[i+run] == aligned[run]) begin
        run++;
      end
      if (run > best) begin
        best = run;
        aligned_start = i;
      end
    end
    if (aligned_start < 0 || aligned.size() < 1000 || logical.size() - aligned_start < 1000) begin
      $error("aligned stream not found (%0d bytes)", aligned.size());
      error_count++;
      return;
    end
    foreach (aligned[k]) begin
      if (aligned_start + k >= logical.size()) break;
      if (aligned[k] != logical[aligned_start+k]) begin
        $error("aligned byte %0d: %h, expected %h", k, aligned[k], logical[aligned_start+k]);
        error_count++;
        break;
      end
      aligned_checked++;
    end
  endtask

  initial begin
    error_count = 0;
    position = 0;
    block = 0;
    lane_phase = 0;
    rst_n = 1'b0;
    #23 rst_n = 1'b1;
    wait (block == Blocks);
    check_aligned();
    $display("%0d NAKs, %0d WRITEs, %0d aligned bytes checked from logical byte %0d, %0d errors",
             naks_seen, writes_seen, aligned_checked, aligned_start, error_count);
    if (naks_seen < 100 || writes_seen < 50) begin
      $error("too few messages");
      error_count++;
    end
    if (error_count == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
