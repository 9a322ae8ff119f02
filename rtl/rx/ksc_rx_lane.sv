// Lane receiver of one link: two aligners, a deskew buffer per lane and the
// de-striping merge. While only one lane streams, its buffer is read on its
// own and the other lane keeps at most its latest block start waiting there.
// At a block start of the streaming lane we pair the two lanes if the other
// one holds a block start that is at most 18 words old, or wait up to 18
// cycles for it while it is up or one good marker short of its lock, and from
// then on both buffers are read in lockstep, so the leading lane's buffer
// absorbs the skew. Each block's marker mask then picks the bytes: both lanes
// (lane 0 first), or only the active one.
`include "ksc_assert.svh"

module ksc_rx_lane
  import ksc_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic           [KSC_NUM_LANES-1:0][7:0] phy_rx_data_i,
    input  logic           [KSC_NUM_LANES-1:0]      phy_rx_valid_i,
    input  ksc_rx_cfg_t                             cfg_i,
    output ksc_rx_bytes_t                           bytes_o,
    output logic           [KSC_NUM_LANES-1:0]      lane_up_o,
    output ksc_lane_mask_t                          mask_seen_o,
    output logic                                    lane_down_o
);

  localparam int unsigned Depth = 32;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned PtrW = IndexW + 1;
  // A waiting block start older than this is from a lane too far out to pair
  localparam logic [PtrW-1:0] StaleCount = PtrW'(KSC_MAX_DESKEW_WORDS + 2);
  localparam logic [4:0] WaitMax = 5'(KSC_MAX_DESKEW_WORDS + 2);
  // The streaming lane starts a wait only if its buffer has room for all of it
  localparam logic [PtrW-1:0] WaitRoom = PtrW'(Depth - KSC_MAX_DESKEW_WORDS - 4);

  typedef struct packed {
    logic                     block_start;
    logic                     good;
    logic                     restart;
    ksc_lane_mask_t           mask;
    logic [KSC_POINTER_W-1:0] pointer;
    logic [7:0]               data;
  } lane_entry_t;

  // Aligners
  logic [KSC_NUM_LANES-1:0] align_valid;
  logic [KSC_NUM_LANES-1:0][7:0] align_data;
  logic [KSC_NUM_LANES-1:0] align_block_start;
  ksc_marker_t [KSC_NUM_LANES-1:0] align_marker;
  logic [KSC_NUM_LANES-1:0] align_good;
  logic [KSC_NUM_LANES-1:0] lane_up;
  logic [KSC_NUM_LANES-1:0] lock_next;
  logic [KSC_NUM_LANES-1:0][7:0] unused_position;

  for (genvar l = 0; l < KSC_NUM_LANES; l++) begin : gen_align
    ksc_lane_align u_align (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .data_i          (phy_rx_data_i[l]),
        .phy_valid_i     (phy_rx_valid_i[l]),
        .bad_markers_i   (cfg_i.bad_markers),
        .good_markers_i  (cfg_i.good_markers),
        .invalid_cycles_i(cfg_i.invalid_cycles),
        .valid_o         (align_valid[l]),
        .data_o          (align_data[l]),
        .block_start_o   (align_block_start[l]),
        .marker_o        (align_marker[l]),
        .marker_good_o   (align_good[l]),
        .locked_o        (lane_up[l]),
        .lock_next_o     (lock_next[l]),
        .position_o      (unused_position[l])
    );
  end

  // Latest good marker fields per lane, for blocks whose marker failed
  ksc_lane_mask_t [KSC_NUM_LANES-1:0] last_mask_q;
  logic [KSC_NUM_LANES-1:0] last_restart_q;
  lane_entry_t [KSC_NUM_LANES-1:0] push_entry;
  logic [KSC_NUM_LANES-1:0] push;

  for (genvar l = 0; l < KSC_NUM_LANES; l++) begin : gen_entry
    assign push[l] = align_valid[l] || align_block_start[l];
    always_comb begin
      push_entry[l] = '0;
      push_entry[l].block_start = align_block_start[l];
      push_entry[l].good = align_good[l];
      push_entry[l].data = align_data[l];
      if (align_good[l]) begin
        push_entry[l].restart = align_marker[l].restart;
        push_entry[l].mask = align_marker[l].lane_mask;
        push_entry[l].pointer = align_marker[l].pointer;
      end else begin
        push_entry[l].restart = last_restart_q[l];
        push_entry[l].mask = last_mask_q[l];
        push_entry[l].pointer = KSC_POINTER_NONE;
      end
    end
  end

  // Deskew buffers
  lane_entry_t [KSC_NUM_LANES-1:0][Depth-1:0] buffer_q;
  logic [KSC_NUM_LANES-1:0][PtrW-1:0] write_ptr_q;
  logic [KSC_NUM_LANES-1:0][PtrW-1:0] write_ptr_d;
  logic [KSC_NUM_LANES-1:0][PtrW-1:0] read_ptr_q;
  logic [KSC_NUM_LANES-1:0][PtrW-1:0] read_ptr_d;
  logic [KSC_NUM_LANES-1:0][PtrW-1:0] count;
  logic [KSC_NUM_LANES-1:0] head_valid;
  lane_entry_t [KSC_NUM_LANES-1:0] head;

  for (genvar l = 0; l < KSC_NUM_LANES; l++) begin : gen_buffer
    assign count[l] = write_ptr_q[l] - read_ptr_q[l];
    assign head_valid[l] = (count[l] != '0);
    assign head[l] = buffer_q[l][read_ptr_q[l][IndexW-1:0]];
    assign write_ptr_d[l] = write_ptr_q[l] + PtrW'(push[l]);

    always_ff @(posedge clk_i) begin
      if (push[l]) begin
        buffer_q[l][write_ptr_q[l][IndexW-1:0]] <= push_entry[l];
      end
    end
  end

  // Merge state
  logic paired_q;
  logic paired_d;
  logic single_q;
  logic single_d;
  logic [4:0] wait_q;
  logic [4:0] wait_d;
  logic [KSC_NUM_LANES-1:0] failed_q;
  logic [KSC_NUM_LANES-1:0] failed_d;
  ksc_lane_mask_t mask_q;
  ksc_lane_mask_t mask_d;
  ksc_rx_bytes_t bytes_q;
  ksc_rx_bytes_t bytes_d;

  logic [KSC_NUM_LANES-1:0] pop;
  logic [KSC_NUM_LANES-1:0] flush;
  logic [KSC_NUM_LANES-1:0] keep_block_start;
  logic stream_lane;
  logic other_lane;
  logic other_usable;
  logic other_locking;
  logic other_ready;
  logic pair_now;
  lane_entry_t marker_entry;

  assign stream_lane = single_q;
  assign other_lane = !single_q;
  assign other_usable = lane_up[other_lane] && !failed_q[other_lane];
  // A lane that relocks a few words behind this one is still worth the wait
  assign other_locking = lock_next[other_lane];
  assign other_ready = head_valid[other_lane] && head[other_lane].block_start &&
      (count[other_lane] <= StaleCount);

  // Block start fields from the good marker, lane 0 first
  always_comb begin
    if (paired_q || pair_now) begin
      marker_entry = (head[0].good || !head[1].good) ? head[0] : head[1];
    end else begin
      marker_entry = head[stream_lane];
    end
  end

  always_comb begin
    paired_d = paired_q;
    single_d = single_q;
    wait_d = wait_q;
    failed_d = failed_q & lane_up;
    mask_d = mask_q;
    pop = '0;
    flush = '0;
    keep_block_start = '0;
    pair_now = 1'b0;
    bytes_d = '0;
    bytes_d.lane_mask = mask_q;
    bytes_d.pointer = KSC_POINTER_NONE;

    if (paired_q) begin
      // Lockstep
      if (!lane_up[0] || !lane_up[1]) begin
        paired_d = 1'b0;
        single_d = !lane_up[0];
        flush = ~lane_up;
        mask_d = '0;
        bytes_d.lost = 1'b1;
      end else if (head_valid[0] && head_valid[1]) begin
        if (head[0].block_start != head[1].block_start) begin
          paired_d = 1'b0;
          single_d = 1'b0;
          flush[1] = 1'b1;
          mask_d = '0;
          bytes_d.lost = 1'b1;
        end else begin
          pop = '1;
          if (head[0].block_start) begin
            mask_d = marker_entry.mask;
            bytes_d.block_start = 1'b1;
            bytes_d.restart = marker_entry.restart;
            bytes_d.lane_mask = marker_entry.mask;
            bytes_d.pointer = marker_entry.pointer;
          end else begin
            unique case (mask_q)
              2'b11: begin
                bytes_d.valid = 2'b11;
                bytes_d.data  = {head[1].data, head[0].data};
              end
              2'b01: begin
                bytes_d.valid   = 2'b01;
                bytes_d.data[0] = head[0].data;
              end
              2'b10: begin
                bytes_d.valid   = 2'b01;
                bytes_d.data[0] = head[1].data;
              end
              default: bytes_d.valid = 2'b00;
            endcase
          end
        end
      end
    end else if (!lane_up[stream_lane]) begin
      // Streaming lane lost: the other one takes over from its next block
      flush[stream_lane] = 1'b1;
      mask_d = '0;
      wait_d = '0;
      bytes_d.lost = 1'b1;
      if (lane_up[other_lane]) begin
        single_d = other_lane;
      end
    end else begin
      // One lane streams
      if (head_valid[stream_lane]) begin
        if (head[stream_lane].block_start) begin
          if (other_usable && other_ready) begin
            pair_now = 1'b1;
            paired_d = 1'b1;
            pop = '1;
            wait_d = '0;
          end else if ((other_usable || other_locking) && (wait_q < WaitMax) &&
                       ((wait_q != '0) || (count[stream_lane] < WaitRoom))) begin
            wait_d = wait_q + 1'b1;
          end else begin
            pop[stream_lane] = 1'b1;
            wait_d = '0;
            if (other_usable && (wait_q == WaitMax)) begin
              failed_d[other_lane] = 1'b1;
            end
          end
          if (pop[stream_lane]) begin
            mask_d = marker_entry.mask;
            bytes_d.block_start = 1'b1;
            bytes_d.restart = marker_entry.restart;
            bytes_d.lane_mask = marker_entry.mask;
            bytes_d.pointer = marker_entry.pointer;
          end
        end else begin
          pop[stream_lane] = 1'b1;
          if (mask_q == ksc_lane_mask_t'(1 << stream_lane)) begin
            bytes_d.valid   = 2'b01;
            bytes_d.data[0] = head[stream_lane].data;
          end else if (mask_q != '0) begin
            // The block names a lane that is not streaming
            bytes_d.lost = 1'b1;
          end
        end
      end

      // The other lane keeps only its latest recent block start
      if (!pair_now) begin
        if (!other_usable) begin
          flush[other_lane] = 1'b1;
        end else if (push[other_lane] && align_block_start[other_lane]) begin
          keep_block_start[other_lane] = 1'b1;
        end else if (head_valid[other_lane] &&
                     (!head[other_lane].block_start || (count[other_lane] > StaleCount))) begin
          flush[other_lane] = 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < KSC_NUM_LANES; l++) begin : gen_read_ptr
    always_comb begin
      if (keep_block_start[l]) begin
        read_ptr_d[l] = write_ptr_q[l];
      end else if (flush[l]) begin
        read_ptr_d[l] = write_ptr_d[l];
      end else begin
        read_ptr_d[l] = read_ptr_q[l] + PtrW'(pop[l]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      last_mask_q <= '0;
      last_restart_q <= '0;
      paired_q <= 1'b0;
      single_q <= 1'b0;
      wait_q <= '0;
      failed_q <= '0;
      mask_q <= '0;
      bytes_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      for (int l = 0; l < KSC_NUM_LANES; l++) begin
        if (align_block_start[l] && align_good[l]) begin
          last_mask_q[l] <= align_marker[l].lane_mask;
          last_restart_q[l] <= align_marker[l].restart;
        end
      end
      paired_q <= paired_d;
      single_q <= single_d;
      wait_q   <= wait_d;
      failed_q <= failed_d;
      mask_q   <= mask_d;
      bytes_q  <= bytes_d;
    end
  end

  // Status
  logic [KSC_NUM_LANES-1:0] lane_up_q;
  ksc_lane_mask_t mask_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_up_q   <= '0;
      mask_seen_q <= '0;
    end else begin
      lane_up_q <= lane_up;
      if (align_block_start[0] && align_good[0]) begin
        mask_seen_q <= align_marker[0].lane_mask;
      end else if (align_block_start[1] && align_good[1]) begin
        mask_seen_q <= align_marker[1].lane_mask;
      end
    end
  end

  // Only the lane settings are used here
  logic unused_cfg;
  logic unused_marker;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.period, cfg_i.latency, cfg_i.retry_budget, cfg_i.voq_cap};
  assign unused_marker = ^{marker_entry.block_start, marker_entry.good, marker_entry.data};

  assign bytes_o = bytes_q;
  assign lane_up_o = lane_up;
  assign mask_seen_o = mask_seen_q;
  assign lane_down_o = |(lane_up_q & ~lane_up);

  `KSC_ASSERT_KNOWN(PhyValidKnown, phy_rx_valid_i)
  `KSC_ASSERT(OneByteInSlotZero, bytes_o.valid != 2'b10)
  `KSC_ASSERT(NoBytesWithBlockStart, bytes_o.block_start |-> bytes_o.valid == 2'b00)
  `KSC_ASSERT(LostAlone, bytes_o.lost |-> (bytes_o.valid == 2'b00) && !bytes_o.block_start)
  `KSC_ASSERT(Lane0NoOverflow, count[0] <= PtrW'(Depth))
  `KSC_ASSERT(Lane1NoOverflow, count[1] <= PtrW'(Depth))
  `KSC_ASSERT(Lane0PushRoom, push[0] && !flush[0] && !pop[0] |-> count[0] < PtrW'(Depth))
  `KSC_ASSERT(Lane1PushRoom, push[1] && !flush[1] && !pop[1] |-> count[1] < PtrW'(Depth))
  `KSC_ASSERT(PairedNeedsBothUp, paired_q |-> $past(lane_up == 2'b11))
  `KSC_COVER(PairedCover, paired_q && bytes_o.valid == 2'b11)
  `KSC_COVER(SkewCover, paired_q && count[0] > PtrW'(8))
  `KSC_COVER(RelockWaitCover, !paired_q && other_locking && (wait_q != '0))

endmodule
