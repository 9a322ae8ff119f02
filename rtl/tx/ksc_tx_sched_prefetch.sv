// Replay index prefetch of the segment scheduler. One register per source
// (NAK head, next new segment, copy head) holds its index entry, so the
// decision never waits on a RAM read. The read port serves the sources in
// priority order, and in cycles that none of them reads it sweeps the index
// for entries whose send deadline has passed.
`include "ksc_assert.svh"

module ksc_tx_sched_prefetch
  import ksc_pkg::*;
  import ksc_tx_sched_pkg::*;
#(
    parameter int unsigned PTR_W = 13,
    localparam int unsigned IndexW = PTR_W + $bits(
        ksc_tx_seg_desc_t
    ) - KSC_ROUND_W + KSC_ROUND_TAG_W
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic             [ KSC_TX_TIME_W-1:0]            time_i,
    input  logic             [ KSC_TX_TIME_W-1:0]            send_deadline_i,
    // Deadline less the time base, in lane time
    input  logic             [ KSC_TX_TIME_W-1:0]            limit_offset_i,
    // Queue heads and the next new number
    input  logic                                             nak_pending_i,
    input  logic             [     KSC_SEQ_W-1:0]            nak_head_i,
    input  logic                                             new_pending_i,
    input  logic             [     KSC_SEQ_W-1:0]            new_seq_i,
    input  logic                                             copy_pending_i,
    input  logic             [     KSC_SEQ_W-1:0]            copy_head_i,
    // Index RAM read port
    output logic                                             index_re_o,
    output logic             [     KSC_SEQ_W-1:0]            index_raddr_o,
    input  logic             [        IndexW-1:0]            index_rdata_i,
    // Entries held for the decision
    input  logic             [KSC_TX_SOURCES-1:0]            consume_i,
    output logic             [KSC_TX_SOURCES-1:0]            entry_valid_o,
    output logic             [KSC_TX_SOURCES-1:0][PTR_W-1:0] entry_start_o,
    output ksc_tx_seg_desc_t [KSC_TX_SOURCES-1:0]            entry_desc_o,
    output logic             [KSC_TX_SOURCES-1:0][KSC_TX_TIME_W-1:0] entry_limit_o,
    output logic             [     KSC_SEQ_W-1:0]            nak_entry_seq_o,
    output logic             [     KSC_SEQ_W-1:0]            copy_entry_seq_o,
    // Deadline sweep
    output logic                                             sweep_expired_o,
    output logic             [     KSC_SEQ_W-1:0]            sweep_seq_o
);

  // Index entry: start pointer and descriptor with the low round bits
  typedef struct packed {
    logic [PTR_W-1:0] start;
    ksc_tx_seg_desc_t desc;
  } entry_t;

  function automatic entry_t unpack_entry(input logic [IndexW-1:0] word);
    entry_t entry;
    logic [PTR_W-1:0] start;
    logic [1:0] kind;
    logic [2:0] coding;
    logic reset;
    logic [KSC_PATCH_W-1:0] patch;
    logic [KSC_DIST_W-1:0] distance;
    logic [KSC_ROUND_TAG_W-1:0] round;
    logic [KSC_LEN_W-1:0] length;
    logic [KSC_TX_TIME_W-1:0] strobe_time;
    {start, kind, coding, reset, patch, distance, round, length, strobe_time} = word;
    entry = '0;
    entry.start = start;
    entry.desc.kind = ksc_seg_kind_e'(kind);
    entry.desc.coding = coding;
    entry.desc.reset = reset;
    entry.desc.patch = patch;
    entry.desc.distance = distance;
    entry.desc.round = KSC_ROUND_W'(round);
    entry.desc.length = length;
    entry.desc.strobe_time = strobe_time;
    return entry;
  endfunction

  // Sources waiting for a read
  logic [KSC_TX_SOURCES-1:0] entry_valid_q;
  entry_t [KSC_TX_SOURCES-1:0] entry_q;
  logic read_busy_q;
  ksc_tx_source_e read_source_q;
  logic [KSC_TX_SOURCES-1:0] need;
  ksc_tx_source_e read_source;

  always_comb begin
    need[SOURCE_NAK] = nak_pending_i && !entry_valid_q[SOURCE_NAK] &&
        !(read_busy_q && read_source_q == SOURCE_NAK);
    need[SOURCE_NEW] = new_pending_i && !entry_valid_q[SOURCE_NEW] &&
        !(read_busy_q && read_source_q == SOURCE_NEW);
    need[SOURCE_COPY] = copy_pending_i && !entry_valid_q[SOURCE_COPY] &&
        !(read_busy_q && read_source_q == SOURCE_COPY);
  end

  logic [KSC_SEQ_W-1:0] sweep_seq_q;
  logic [KSC_SEQ_W-1:0] sweep_read_seq_q;
  logic [KSC_SEQ_W-1:0] read_seq_q;

  // Read arbitration
  always_comb begin
    index_re_o = 1'b1;
    read_source = SOURCE_SWEEP;
    index_raddr_o = sweep_seq_q;
    if (need[SOURCE_NAK]) begin
      read_source   = SOURCE_NAK;
      index_raddr_o = nak_head_i;
    end else if (need[SOURCE_NEW]) begin
      read_source   = SOURCE_NEW;
      index_raddr_o = new_seq_i;
    end else if (need[SOURCE_COPY]) begin
      read_source   = SOURCE_COPY;
      index_raddr_o = copy_head_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_seq_q <= '0;
      sweep_read_seq_q <= '0;
    end else if (read_source == SOURCE_SWEEP) begin
      sweep_seq_q <= sweep_seq_q + 1'b1;
      sweep_read_seq_q <= sweep_seq_q;
    end
  end

  // Entry registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      read_source_q <= SOURCE_NAK;
      read_seq_q <= '0;
      entry_valid_q <= '0;
      entry_q <= '0;
    end else begin
      read_busy_q   <= index_re_o;
      read_source_q <= read_source;
      read_seq_q    <= index_raddr_o;
      for (int s = 0; s < KSC_TX_SOURCES; s++) begin
        if (consume_i[s]) begin
          entry_valid_q[s] <= 1'b0;
        end else if (read_busy_q && read_source_q == ksc_tx_source_e'(s)) begin
          entry_valid_q[s] <= 1'b1;
          entry_q[s] <= unpack_entry(index_rdata_i);
        end
      end
    end
  end

  // The NAK and copy entries belong to the queue heads; the sequence number is
  // not in the entry, so we keep the number that was read beside it. A push
  // onto the copy stack changes its head, which leaves a stale copy entry.
  logic [KSC_SEQ_W-1:0] nak_entry_seq_q;
  logic [KSC_SEQ_W-1:0] copy_entry_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nak_entry_seq_q  <= '0;
      copy_entry_seq_q <= '0;
    end else begin
      if (read_busy_q && read_source_q == SOURCE_NAK) begin
        nak_entry_seq_q <= nak_head_i;
      end
      if (read_busy_q && read_source_q == SOURCE_COPY) begin
        copy_entry_seq_q <= read_seq_q;
      end
    end
  end

  for (genvar s = 0; s < KSC_TX_SOURCES; s++) begin : gen_entries
    assign entry_start_o[s] = entry_q[s].start;
    assign entry_desc_o[s]  = entry_q[s].desc;
  end

  // Lane time before which each entry's bytes must have been taken by the
  // lanes, kept beside the entry so that the decision reads it from a flop.
  // It is worked out again in every cycle to follow SEND_DEADLINE.
  logic [KSC_TX_SOURCES-1:0][KSC_TX_TIME_W-1:0] entry_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_limit_q <= '0;
    end else begin
      for (int s = 0; s < KSC_TX_SOURCES; s++) begin
        if (read_busy_q && read_source_q == ksc_tx_source_e'(s)) begin
          entry_limit_q[s] <= unpack_entry(index_rdata_i).desc.strobe_time + limit_offset_i;
        end else begin
          entry_limit_q[s] <= entry_q[s].desc.strobe_time + limit_offset_i;
        end
      end
    end
  end

  assign entry_limit_o = entry_limit_q;
  assign entry_valid_o = entry_valid_q;
  assign nak_entry_seq_o = nak_entry_seq_q;
  assign copy_entry_seq_o = copy_entry_seq_q;

  // Deadline sweep
  logic sweep_check;
  logic [KSC_TX_TIME_W-1:0] sweep_elapsed;

  assign sweep_check = read_busy_q && read_source_q == SOURCE_SWEEP;
  assign sweep_elapsed = time_i - unpack_entry(index_rdata_i).desc.strobe_time;
  assign sweep_expired_o = sweep_check && sweep_elapsed >= send_deadline_i;
  assign sweep_seq_o = sweep_read_seq_q;

  // Assertions
  `KSC_ASSERT(ConsumeOnlyHeld, (consume_i & ~entry_valid_q) == '0)
  `KSC_ASSERT(PrefetchMatchesHead,
              entry_valid_q[SOURCE_NAK] |-> nak_pending_i && nak_entry_seq_q == nak_head_i)

endmodule
