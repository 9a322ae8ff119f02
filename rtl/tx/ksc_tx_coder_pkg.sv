// Defect coder internal types: round descriptors between the passes and bit-stream slices

package ksc_tx_coder_pkg;

  import ksc_pkg::*;

  // Event word store shared by the two passes
  localparam int unsigned KSC_STORE_WORDS = 32;
  localparam int unsigned KSC_STORE_ADDR_W = $clog2(KSC_STORE_WORDS);
  localparam int unsigned KSC_STORE_COUNT_W = KSC_STORE_ADDR_W + 1;
  localparam int unsigned KSC_POP_W = 7;
  localparam int unsigned KSC_STORE_W = KSC_POP_W + KSC_WORD_W;

  // Repeat mask ring, even and odd words in two banks so that one event word
  // can finish one mask word and open the next in the same cycle
  localparam int unsigned KSC_MASK_BANKS = 2;
  localparam int unsigned KSC_MASK_BANK_WORDS = KSC_STORE_WORDS / KSC_MASK_BANKS;
  localparam int unsigned KSC_MASK_BANK_ADDR_W = KSC_STORE_ADDR_W - 1;
  localparam int unsigned KSC_MASK_LEN_W = KSC_STAB_W;

  // Sized rounds waiting for pass two
  localparam int unsigned KSC_ROUND_QUEUE = 8;
  localparam int unsigned KSC_ROUND_COUNT_W = $clog2(KSC_ROUND_QUEUE + 1);

  // Defects taken from a word per cycle
  localparam int unsigned KSC_SLICE_DEFECTS = 8;
  localparam int unsigned KSC_SLICE_W = 3;
  localparam int unsigned KSC_SLICE_COUNT_W = 4;
  localparam int unsigned KSC_POS_W = 6;

  // Bit counts of a round in each coding
  localparam int unsigned KSC_SIZE_BITS_W = 13;
  localparam int unsigned KSC_SIZE_BYTES_W = KSC_SIZE_BITS_W - 3;
  localparam int unsigned KSC_RICE_CODINGS = KSC_RICE_K_MAX - KSC_RICE_K_MIN + 1;

  // Bit-stream slices from pass two to the packer
  localparam int unsigned KSC_CHUNK_W = 128;
  localparam int unsigned KSC_CHUNK_LEN_W = 8;
  localparam int unsigned KSC_RUN_WORDS_W = 2;
  localparam int unsigned KSC_CODEWORD_W = 22;
  localparam int unsigned KSC_OFFSET_W = 7;

  typedef struct packed {
    ksc_tx_seg_desc_t            desc;
    logic [KSC_STORE_ADDR_W-1:0] start;
    logic [KSC_BEAT_W-1:0]       words;
    logic [KSC_MAX_BEATS-1:0]    read_mask;
    logic                        pair;
    ksc_inner_coding_e           inner;
    logic [KSC_MASK_LEN_W-1:0]   mask_bits;
    logic [KSC_MAX_BEATS-1:0]    mask_words;
  } ksc_coder_round_t;

  typedef struct packed {
    ksc_tx_seg_desc_t           desc;
    logic                       final_slice;
    logic                       pad_ones;
    logic [KSC_RUN_WORDS_W-1:0] run_words;
    logic [KSC_CHUNK_LEN_W-1:0] length;
    logic [KSC_CHUNK_W-1:0]     bits;
  } ksc_coder_slice_t;

endpackage
