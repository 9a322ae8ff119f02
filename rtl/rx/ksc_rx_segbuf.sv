// Store-and-forward segment buffer of one link: 512 payload bytes in flops as
// 64 words, and a queue of 32 descriptors in segment order. A segment writes
// its payload past the reservation pointer as it arrives and reserves the words
// when it ends. A second search candidate writes one region further on; if it
// is kept, its descriptor skips the region in front of it.
// Its descriptor comes after the CRC-32 and the window, and either sends the
// words to reconstruction or only frees them, so a segment that fails leaves
// no hole behind.
`include "ksc_assert.svh"

module ksc_rx_segbuf
  import ksc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Reservation and payload writes
    input logic reserve_valid_i,
    input logic [KSC_SEGBUF_INDEX_W-1:0] reserve_words_i,
    output logic [KSC_SEGBUF_INDEX_W-1:0] reserve_base_o,
    output logic [KSC_SEGBUF_INDEX_W:0] free_words_o,
    output logic descriptor_room_o,
    input logic [1:0][1:0] write_valid_i,
    input logic [1:0][1:0][KSC_SEGBUF_INDEX_W+2:0] write_addr_i,
    input logic [1:0][7:0] write_data_i,
    // Descriptors
    input logic push_valid_i,
    input logic push_deliver_i,
    input ksc_rx_seg_desc_t push_desc_i,
    input logic [3:0] push_words_i,
    input logic push_skip_i,
    // Reconstruction
    output logic seg_valid_o,
    input logic seg_ready_i,
    output ksc_rx_payload_t seg_o
);

  localparam int unsigned Words = KSC_SEGBUF_BYTES / KSC_BYTES_PER_WORD;
  localparam int unsigned IndexW = $clog2(Words);
  localparam int unsigned PtrW = IndexW + 1;
  localparam int unsigned Descriptors = 32;
  // Segments between their header and their descriptor: one in the body, one deciding
  localparam int unsigned InFlight = 2;

  typedef struct packed {
    logic             deliver;
    logic             skip;
    logic [3:0]       words;
    ksc_rx_seg_desc_t desc;
  } descriptor_t;

  localparam int unsigned DescriptorW = $bits(descriptor_t);
  localparam int unsigned CountW = $clog2(Descriptors + 1);

  // Payload words
  logic [Words-1:0][KSC_WORD_W-1:0] store_q;

  // Two writers, each with both bytes of the cycle
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < 2; j++) begin
        if (write_valid_i[k][j]) begin
          store_q[write_addr_i[k][j][KSC_SEGBUF_INDEX_W+2:3]][8*write_addr_i[k][j][2:0]+:8] <= write_data_i[j];
        end
      end
    end
  end

  // Word pointers
  logic [PtrW-1:0] reserve_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] used_words;

  assign used_words = reserve_ptr_q - read_ptr_q;
  assign free_words_o = PtrW'(Words) - used_words;
  assign reserve_base_o = reserve_ptr_q[IndexW-1:0];

  // Descriptor queue
  descriptor_t push_entry;
  descriptor_t head;
  logic head_valid;
  logic head_pop;
  logic push_ready;
  logic [CountW-1:0] queued;

  assign push_entry = '{
          deliver: push_deliver_i,
          skip: push_skip_i,
          words: push_words_i,
          desc: push_desc_i
      };

  ksc_fifo #(
      .WIDTH(DescriptorW),
      .DEPTH(Descriptors)
  ) u_descriptors (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (queued)
  );

  assign descriptor_room_o = (queued + CountW'(InFlight)) < CountW'(Descriptors);

  // Output words
  logic [3:0] out_index_q;
  logic [3:0] out_words;
  logic [3:0] last_bytes;
  logic out_last;
  logic [IndexW-1:0] out_word;
  logic [IndexW-1:0] skip_words;

  // A second search candidate's payload lies one region in
  assign skip_words = head.skip ? IndexW'(KSC_SEGBUF_REGION_WORDS) : '0;

  assign out_words  = (head.desc.length == '0) ? 4'd1 : 4'((head.desc.length + 7'd7) >> 3);
  assign last_bytes = 4'(head.desc.length - {out_words - 4'd1, 3'b000});
  assign out_last   = (out_index_q == out_words - 4'd1);
  assign out_word   = read_ptr_q[IndexW-1:0] + skip_words + IndexW'(out_index_q);

  always_comb begin
    seg_o = '0;
    seg_o.desc = head.desc;
    seg_o.first = (out_index_q == '0);
    seg_o.last = out_last;
    seg_o.bytes = out_last ? last_bytes : 4'(KSC_BYTES_PER_WORD);
    if (head.desc.length != '0) begin
      seg_o.data = store_q[out_word];
    end
  end

  assign seg_valid_o = head_valid && head.deliver;
  assign head_pop = head_valid && (!head.deliver || (seg_ready_i && out_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_ptr_q <= '0;
      read_ptr_q <= '0;
      out_index_q <= '0;
    end else begin
      if (reserve_valid_i) begin
        reserve_ptr_q <= reserve_ptr_q + PtrW'(reserve_words_i);
      end
      if (head_pop) begin
        read_ptr_q  <= read_ptr_q + PtrW'(skip_words) + PtrW'(head.words);
        out_index_q <= '0;
      end else if (seg_valid_o && seg_ready_i) begin
        out_index_q <= out_index_q + 1'b1;
      end
    end
  end

  `KSC_ASSERT_KNOWN(ControlKnown, {reserve_valid_i, push_valid_i, write_valid_i, seg_ready_i})
  `KSC_ASSERT(ReserveFits, reserve_valid_i |-> PtrW'(reserve_words_i) <= free_words_o)
  `KSC_ASSERT(PushTaken, push_valid_i |-> push_ready)
  `KSC_ASSERT(WordsCovered,
              head_valid && head.deliver && (head.desc.length != '0) |-> out_words == head.words)
  `KSC_ASSERT(SkipHasWords, head_valid && head.skip |-> head.words != '0)
  `KSC_ASSERT(UsedInRange, used_words <= PtrW'(Words))
  `KSC_ASSERT(SegHeld, seg_valid_o && !seg_ready_i |=> seg_valid_o && $stable(seg_o))
  `KSC_COVER(FullCover, free_words_o < PtrW'(10))
  `KSC_COVER(StallCover, seg_valid_o && !seg_ready_i)

endmodule
